# hbv_jobs, 2 contexts, 8 ring indices each reused only after its completion, tags 0 to 3, every opcode and unknown ones, pool pages granted on request, ring entries that end in any cycle after their head, with or without a read error
# prove: invariants that tie the table's registers to the checker and the unit model
# commit: one VERIFY_AGG of one record, units that answer every command in the next cycle
[tasks]
prove
cover
commit

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 11
commit: mode cover
commit: depth 64
timeout 600
commit: timeout 2400

[engines]
# yices left the induction step of the prove task undecided after 10 minutes.
prove: smtbmc bitwuzla
cover: smtbmc yices
commit: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -D JOBS_INVARIANTS --top hbv_jobs_formal rtl/pkg/hbv_pkg.sv rtl/common/hbv_fifo.sv rtl/common/hbv_ram_1r1w.sv -f rtl/jobs/jobs.f formal/hbv_jobs_props.sv formal/hbv_jobs_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top hbv_jobs_formal rtl/pkg/hbv_pkg.sv rtl/common/hbv_fifo.sv rtl/common/hbv_ram_1r1w.sv -f rtl/jobs/jobs.f formal/hbv_jobs_props.sv formal/hbv_jobs_formal.sv
commit: read_slang -D FORMAL -D SYNTHESIS -D JOBS_COMMIT_COVER --top hbv_jobs_formal rtl/pkg/hbv_pkg.sv rtl/common/hbv_fifo.sv rtl/common/hbv_ram_1r1w.sv -f rtl/jobs/jobs.f formal/hbv_jobs_props.sv formal/hbv_jobs_formal.sv
prep -top hbv_jobs_formal
async2sync
setundef -undriven -zero
dffunmap

[files]
rtl rtl
formal dv/formal
