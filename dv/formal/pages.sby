# hbv_pair_pages, 3 contexts, 16 pages, jobs that hold their pages for at most 1 cycle
[tasks]
wait
cover
order
owner

[options]
wait: mode bmc
wait: depth 8
cover: mode cover
cover: depth 8
order: mode prove
order: depth 4
owner: mode bmc
owner: depth 7
timeout 600

[engines]
wait: abc bmc3
cover: smtbmc bitwuzla
order: smtbmc yices
owner: abc bmc3

[script]
wait: read_slang -D FORMAL -D SYNTHESIS --top hbv_pair_pages_formal rtl/pkg/hbv_pkg.sv rtl/pair/hbv_pair_pages.sv formal/hbv_pair_pages_props.sv formal/hbv_pair_pages_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top hbv_pair_pages_formal rtl/pkg/hbv_pkg.sv rtl/pair/hbv_pair_pages.sv formal/hbv_pair_pages_props.sv formal/hbv_pair_pages_formal.sv
order: read_slang -D FORMAL -D PAGES_INVARIANTS -D SYNTHESIS --top hbv_pair_pages_formal rtl/pkg/hbv_pkg.sv rtl/pair/hbv_pair_pages.sv formal/hbv_pair_pages_props.sv formal/hbv_pair_pages_formal.sv
owner: read_slang -D FORMAL -D SYNTHESIS --top hbv_pair_pages_formal rtl/pkg/hbv_pkg.sv rtl/pair/hbv_pair_pages.sv formal/hbv_pair_pages_props.sv formal/hbv_pair_pages_formal.sv
prep -top hbv_pair_pages_formal
flatten
wait: delete hbv_pair_pages_formal/u_props.f_owned_whole hbv_pair_pages_formal/u_props.f_owner_gen hbv_pair_pages_formal/u_props.f_page_list hbv_pair_pages_formal/u_props.f_owner_change hbv_pair_pages_formal/u_props.f_idle
order: delete hbv_pair_pages_formal/u_props.f_owned_whole hbv_pair_pages_formal/u_props.f_owner_gen hbv_pair_pages_formal/u_props.f_page_list hbv_pair_pages_formal/u_props.f_owner_change hbv_pair_pages_formal/u_props.f_idle
order: delete hbv_pair_pages_formal/u_props.f_wait_bound
owner: delete hbv_pair_pages_formal/u_props.f_grant_head hbv_pair_pages_formal/u_props.f_grant_when_fits hbv_pair_pages_formal/u_props.f_wait_bound
opt_clean
async2sync
setundef -undriven -zero
dffunmap

[files]
rtl rtl
formal dv/formal
