// sched
rtl/sched/hbv_sched_pkg.sv
rtl/sched/hbv_sched_queue.sv
rtl/sched/hbv_sched_arbiter.sv
rtl/sched/hbv_sched_pending.sv
rtl/sched/hbv_sched_ready.sv
rtl/sched/hbv_sched_seq.sv
rtl/sched/hbv_sched_issue.sv
rtl/sched/hbv_sched.sv
