# hbv_jobs, 2 contexts, 8 ring indices, every opcode and unknown ones, pool pages granted on request
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 11
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top hbv_jobs_formal rtl/pkg/hbv_pkg.sv rtl/common/hbv_fifo.sv rtl/common/hbv_ram_1r1w.sv -f rtl/jobs/jobs.f formal/hbv_jobs_props.sv formal/hbv_jobs_formal.sv
prep -top hbv_jobs_formal
async2sync
setundef -undriven -zero
dffunmap

[files]
rtl rtl
formal dv/formal
