# hbv_sched, 2 contexts, registers 0 to 7, multiply and linear operations without flags
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12
timeout 1200

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top hbv_sched_formal rtl/pkg/hbv_pkg.sv -f rtl/sched/sched.f formal/hbv_sched_props.sv formal/hbv_sched_formal.sv
prep -top hbv_sched_formal
async2sync
setundef -undriven -zero
dffunmap

[files]
rtl rtl
formal dv/formal
