# hbv_pair_pages, 3 contexts, 16 pages, pages held for at most 1 cycle
[tasks]
order
owner
cover

[options]
order: mode bmc
order: depth 12
owner: mode bmc
owner: depth 8
cover: mode cover
cover: depth 8
timeout 900

[engines]
order: abc bmc3
owner: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top hbv_pair_pages_formal rtl/pkg/hbv_pkg.sv rtl/pair/hbv_pair_pages.sv formal/hbv_pair_pages_props.sv formal/hbv_pair_pages_formal.sv
prep -top hbv_pair_pages_formal
flatten
order: delete hbv_pair_pages_formal/u_props.f_owned_whole hbv_pair_pages_formal/u_props.f_owner_gen hbv_pair_pages_formal/u_props.f_page_list hbv_pair_pages_formal/u_props.f_owner_change hbv_pair_pages_formal/u_props.f_idle
owner: delete hbv_pair_pages_formal/u_props.f_grant_head hbv_pair_pages_formal/u_props.f_grant_when_fits hbv_pair_pages_formal/u_props.f_wait_bound
opt_clean
async2sync
setundef -undriven -zero
dffunmap

[files]
rtl rtl
formal dv/formal
