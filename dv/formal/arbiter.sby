# hbv_sched_arbiter, free requests, enables and clears
# requesters: 16 requesters, age limit 4
# age: 4 requesters, age limit 8
[tasks]
requesters
age

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
requesters: read_slang -D FORMAL -D SYNTHESIS -G Requesters=16 -G AgeLimit=4 --top hbv_sched_arbiter_formal rtl/sched/hbv_sched_arbiter.sv formal/hbv_sched_arbiter_props.sv formal/hbv_sched_arbiter_formal.sv
age: read_slang -D FORMAL -D SYNTHESIS -G Requesters=4 -G AgeLimit=8 --top hbv_sched_arbiter_formal rtl/sched/hbv_sched_arbiter.sv formal/hbv_sched_arbiter_props.sv formal/hbv_sched_arbiter_formal.sv
prep -top hbv_sched_arbiter_formal
async2sync
dffunmap

[files]
rtl rtl
formal dv/formal
