rtl/jobs/hbv_jobs_pkg.sv
rtl/jobs/hbv_jobs_arbiter.sv
rtl/jobs/hbv_jobs_order.sv
rtl/jobs/hbv_jobs.sv
