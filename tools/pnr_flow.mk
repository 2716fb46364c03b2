# Synthesis and reference steps inside the layout flow's make call. The flow
# exports its variables (sources, libraries of the slow corner, cells not to
# use, constraints), so synthesis reads the same settings as layout.

.PHONY: tcms-synth tcms-ref

tcms-synth:
	mkdir -p $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR) $(dir $(PNR_NETLIST))
	$(SYNTH) --orfs -o $(PNR_NETLIST) $(PNR_SYNTH_OPTIONS) 2>&1 | tee $(LOG_DIR)/gatesyn.log

tcms-ref:
	mkdir -p $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR) $(dir $(PNR_REF))
	$(SYNTH) --orfs -ref $(PNR_REF) 2>&1 | tee $(LOG_DIR)/gatesyn_ref.log

# Equivalence job: the reference against the routed netlist, with the
# synthesis stages as hints. The checker wants its inputs one folder below.
.PHONY: tcms-equiv-job
tcms-equiv-job:
	mkdir -p $(PNR_EQUIV_DIR)
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/reference.v.boxes']"; \
	  echo "verilog_design1_top: '$(DESIGN_NAME)'"; \
	  echo "verilog_design2_top: '$(DESIGN_NAME)'"; \
	  echo "liberty_files: [$(shell echo $(WC_LIB_FILES) | sed "s/\([^ ]*\)/'\1'/g; s/ /, /g")]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	} > $(PNR_EQUIV_DIR)/job.yaml
