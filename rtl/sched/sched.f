// sched
