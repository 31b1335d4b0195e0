# Run by dv/mutants/prove.sh, in a folder that holds the sources and the mutant copy
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top hbv_jobs_admit_m56_miter hbv_pkg.sv hbv_jobs_pkg.sv hbv_jobs_admit.sv hbv_jobs_admit_m56.sv hbv_jobs_admit_m56_miter.sv
prep -top hbv_jobs_admit_m56_miter
flatten
async2sync
dffunmap

[files]
hbv_pkg.sv
hbv_jobs_pkg.sv
hbv_jobs_admit.sv
hbv_jobs_admit_m56.sv mutant/hbv_jobs_admit.sv
hbv_jobs_admit_m56_miter.sv
