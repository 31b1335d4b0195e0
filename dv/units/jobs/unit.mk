UNIT_TESTS += test-jobs

JOBS_TB := dv/units/jobs/tb_jobs_ref_pkg.sv dv/units/jobs/tb_jobs_build.sv \
	dv/units/jobs/tb_hbv_jobs.sv

$(BUILD)/jobs/obj/tb_hbv_jobs: rtl/pkg/hbv_pkg.sv $(wildcard rtl/common/*.sv rtl/jobs/*.sv) \
		rtl/jobs/jobs.f $(JOBS_TB)
	@mkdir -p $(BUILD)/jobs
	$(VERILATE) --top-module tb_hbv_jobs -Mdir $(BUILD)/jobs/obj -o tb_hbv_jobs \
		rtl/pkg/hbv_pkg.sv rtl/common/hbv_fifo.sv rtl/common/hbv_ram_1r1w.sv \
		-f rtl/jobs/jobs.f $(JOBS_TB) > $(BUILD)/jobs/build.log

test-jobs: $(BUILD)/jobs/obj/tb_hbv_jobs
	$(BUILD)/jobs/obj/tb_hbv_jobs $(SIM_ARGS)

# The same test with HBV_RAM_MACROS. Outside make test, because no array of the job table in
# this test's configuration is large enough for a macro, so the build holds none.
$(BUILD)/jobs/macros/tb_hbv_jobs: rtl/pkg/hbv_pkg.sv $(wildcard rtl/common/*.sv rtl/jobs/*.sv) \
		rtl/jobs/jobs.f rtl/common/sim/macros.f $(JOBS_TB)
	@mkdir -p $(BUILD)/jobs
	$(VERILATE) --top-module tb_hbv_jobs -Mdir $(BUILD)/jobs/macros -o tb_hbv_jobs +define+HBV_RAM_MACROS \
		-f rtl/common/sim/macros.f rtl/pkg/hbv_pkg.sv rtl/common/hbv_fifo.sv rtl/common/hbv_ram_1r1w.sv \
		-f rtl/jobs/jobs.f $(JOBS_TB) > $(BUILD)/jobs/macros.log

test-jobs-macros: $(BUILD)/jobs/macros/tb_hbv_jobs
	$(BUILD)/jobs/macros/tb_hbv_jobs $(SIM_ARGS)

.PHONY: test-jobs-macros
