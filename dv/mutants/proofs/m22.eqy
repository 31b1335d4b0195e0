# Run by dv/mutants/prove.sh, in a folder that holds the sources and the mutant copy
[gold]
read_slang -D SYNTHESIS --top hbv_jobs_order hbv_pkg.sv hbv_fifo.sv hbv_jobs_pkg.sv hbv_jobs_order.sv
prep -top hbv_jobs_order
async2sync

[gate]
read_slang -D SYNTHESIS --top hbv_jobs_order hbv_pkg.sv hbv_fifo.sv hbv_jobs_pkg.sv mutant/hbv_jobs_order.sv
prep -top hbv_jobs_order
async2sync

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
