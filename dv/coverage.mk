# Coverage target

COVERAGE_DIR ?= $(BUILD)/coverage
COVERAGE_LISTS ?= dv/tests.list dv/salu/tests.list
COVERAGE_BUILDS ?= large small salu_large salu_small
COVERAGE_TOPS ?= tb_tcms_top tb_tcms_core tb_tcms_update tb_tcms_drain tb_tcms_reporter tb_tcms_regs tb_tcms_epoch \
  tb_tcms_hash tb_tcms_fifo tb_tcms_ram_1r1w tb_tcms_skid tb_tcms_fifo_ram tb_tcms_ram_1r1w_wide \
  tb_tcms_salu_top tb_tcms_salu_alu
COVERAGE_WAIVERS ?= dv/coverage_waivers.txt
COVERAGE_SALU_WAIVERS ?= dv/salu/coverage_waivers.txt

.PHONY: coverage

coverage: export TCMS_COV_BUILD = $(COV_BUILD)
coverage: export TCMS_COV_SALU_BUILD = $(COV_SALU_BUILD)
coverage: export TCMS_COV_PARAM = $(COV_PARAM)
coverage: export TCMS_COV_C = $(COV_C)
coverage: export TCMS_COV_RUN = $(COV_RUN)
coverage: export TCMS_COV_MERGE = $(COV_MERGE)
coverage: export TCMS_COV_ANNOTATE = $(COV_ANNOTATE)
coverage:
	@mkdir -p $(COVERAGE_DIR)
	$(PYTHON) dv/coverage.py $(addprefix --list ,$(COVERAGE_LISTS)) --build-dir $(COVERAGE_DIR) --jobs $(JOBS) \
	  --tops '$(COVERAGE_TOPS)' --builds '$(COVERAGE_BUILDS)' --waivers $(COVERAGE_WAIVERS) \
	  --salu-waivers $(COVERAGE_SALU_WAIVERS) \
	  $(if $(ONLY),--only '$(ONLY)') $(if $(REPORT_ONLY),--report-only) $(if $(ALL_TESTS),--all-tests) \
	  $(if $(VERILATOR_LEFT),--verilator-left '$(VERILATOR_LEFT)') \
	  $(if $(JOB_SLOTS),--slots $(JOB_SLOTS))
