# Run in this folder: sby -f m33.sby
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G Cfg=hbv_pkg::HBV_CFG_NO_G1 --top hbv_jobs hbv_pkg.sv hbv_fifo.sv hbv_ram_1r1w.sv hbv_jobs_pkg.sv hbv_jobs_arbiter.sv hbv_jobs_order.sv hbv_jobs_admit.sv hbv_jobs_events.sv hbv_jobs_output.sv hbv_jobs.sv hbv_jobs_m33_props.sv
prep -top hbv_jobs
flatten
async2sync
dffunmap

[files]
../../../rtl/pkg/hbv_pkg.sv
../../../rtl/common/hbv_fifo.sv
../../../rtl/common/hbv_ram_1r1w.sv
../../../rtl/jobs/hbv_jobs_pkg.sv
../../../rtl/jobs/hbv_jobs_arbiter.sv
../../../rtl/jobs/hbv_jobs_order.sv
../../../rtl/jobs/hbv_jobs_admit.sv
../../../rtl/jobs/hbv_jobs_events.sv
../../../rtl/jobs/hbv_jobs_output.sv
../../../rtl/jobs/hbv_jobs.sv
hbv_jobs_m33_props.sv
