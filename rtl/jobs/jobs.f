rtl/jobs/hbv_jobs_pkg.sv
rtl/jobs/hbv_jobs_arbiter.sv
rtl/jobs/hbv_jobs_order.sv
rtl/jobs/hbv_jobs_admit.sv
rtl/jobs/hbv_jobs_events.sv
rtl/jobs/hbv_jobs_output.sv
rtl/jobs/hbv_jobs.sv
