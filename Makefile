# Titania-CMS

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
PYTHON ?= python3
# Job slots follow the cores this process may run on, which taskset limits
JOBS ?= $(shell nproc)
BUILDS := large small formal

# Lint and elaborate each build with its top, given as BUILD:TOP pairs. Each pair reads
# rtl/tcms_BUILD.f.
LINT_TOP ?= tcms_top
SALU_BUILDS := salu_large salu_small salu_formal
LPM_BUILDS := lpm_large lpm_small lpm_formal
CHECK_PAIRS ?= $(foreach build,$(BUILDS),$(build):$(LINT_TOP)) \
  $(foreach build,$(SALU_BUILDS),$(build):tcms_salu_top) \
  $(foreach build,$(LPM_BUILDS),$(build):tcms_lpm_top)
CLOCK_GATE_MODULE := $(if $(wildcard rtl/tcms_clock_gate.sv),tcms_clock_gate)

# Test lists of make test and tables of make mutants: the sketch's, the stateful
# stage's and the LPM lookup's. TEST_LIST=FILE alone still runs one list.
TEST_LIST ?= dv/tests.list
SALU_TEST_LIST := dv/salu/tests.list
LPM_TEST_LIST := dv/lpm/tests.list
TEST_LISTS ?= $(if $(filter command line,$(origin TEST_LIST)),$(TEST_LIST),$(TEST_LIST) $(SALU_TEST_LIST) $(LPM_TEST_LIST))
MUTANT_TABLES ?= dv/mutants/mutants.tsv dv/salu/mutants.tsv dv/lpm/mutants.tsv
MUTANT_RUNNER := dv/mutants/run_mutants.py

# The proofs take up to three job slots, and one on a machine of two or three cores. Their
# whole-run limit grows as the job count falls, because each task keeps its own time-out.
FORMAL_JOBS ?= $(shell jobs=$$(( $(JOBS) / 2 )); echo $$(( jobs < 1 ? 1 : jobs > 3 ? 3 : jobs )))
FORMAL_LIMIT ?= $(shell echo $$(( 3600 * 3 / $(FORMAL_JOBS) )))

include tools/tools.mk
include syn/boxes.mk
include dv/coverage.mk
include formal/formal.mk

.PHONY: help lint test elab model synth synth-sketch synth-salu synth-lpm pnr pnr-unit mutants ci versions clean

help:
	@echo "Targets:"
	@echo "  lint      lint every build with its top (CHECK_PAIRS=$(CHECK_PAIRS))"
	@echo "  test      run the test lists in the simulator (TEST_LISTS=$(TEST_LISTS), ONLY=regex)"
	@echo "  elab      synthesis lint of every build with its top"
	@echo "  model     run the protocol models"
	@echo "  synth     synthesize the large build of every block (synth-sketch, synth-salu, synth-lpm)"
	@echo "  synth-sketch  synthesize the sketch's large build"
	@echo "  synth-salu  synthesize the stateful stage's large build"
	@echo "  synth-lpm  synthesize the LPM lookup's large build"
	@echo "  pnr       lay out and prove each unit of PNR_UNITS ($(PNR_UNITS)), then run gatesim"
	@echo "  gatesim   run the small builds' netlists of every block: top-level tests and reset checks"
	@echo "  mutants   run the mutant tables (MUTANT_TABLES=$(MUTANT_TABLES))"
	@echo "  coverage  line, branch and cover-point coverage in Verilator"
	@echo "  formal    bounded and unbounded proofs of the core and the stage, also run by ci"
	@echo "  formal-deep  deeper proofs of the core and the stage that take too long for ci"
	@echo "  ci        lint, test, elab, coverage, mutants and formal, with one closing count"
	@echo "  versions  print the version of every tool"
	@echo "  clean     remove $(BUILD)/"

lint:
	@echo "Linting $(CHECK_PAIRS)"
	@status=0; \
	for pair in $(CHECK_PAIRS); do \
	  build=$${pair%%:*}; top=$${pair#*:}; \
	  if $(call LINT_VERILATOR,rtl/tcms_$$build.f,$$top); then \
	    echo "lint verilator $$build $$top: ok"; \
	  else \
	    echo "lint verilator $$build $$top: FAILED"; status=1; \
	  fi; \
	  if $(call LINT_SLANG,rtl/tcms_$$build.f,$$top); then \
	    echo "lint slang $$build $$top: ok"; \
	  else \
	    echo "lint slang $$build $$top: FAILED"; status=1; \
	  fi; \
	done; \
	exit $$status

# Simulator commands of the test and mutant runners
test mutants: export TCMS_SIM_TEST = $(SIM_TEST)
test mutants: export TCMS_SIM_TEST_PARAM = $(SIM_TEST_PARAM)
test mutants: export TCMS_SIM_TEST_INIT = $(SIM_TEST_INIT)
test mutants: export TCMS_SIM_TEST_C = $(SIM_TEST_C)
test: export TCMS_VSIM_TEST_BUILD = $(VSIM_TEST_BUILD)
test: export TCMS_VSIM_TEST_PARAM = $(VSIM_TEST_PARAM)
test: export TCMS_VSIM_TEST_INIT = $(VSIM_TEST_INIT)
test: export TCMS_VSIM_TEST_C = $(VSIM_TEST_C)
test: export TCMS_VSIM_TEST_RUN = $(VSIM_TEST_RUN)
test:
	@mkdir -p $(BUILD)/tests
	$(PYTHON) dv/run_tests.py $(addprefix --list ,$(TEST_LISTS)) --build-dir $(BUILD)/tests --jobs $(JOBS) \
	  $(if $(ONLY),--only '$(ONLY)') $(if $(TEST_COUNTS),--counts $(TEST_COUNTS)) \
	  $(if $(TEST_RESULTS),--results $(TEST_RESULTS)) \
	  $(if $(VERILATOR_LEFT),--verilator-left '$(VERILATOR_LEFT)' --verilator-left-lists '$(COVERAGE_LISTS)') \
	  $(if $(JOB_SLOTS),--slots $(JOB_SLOTS))

elab:
	@echo "Synthesis lint of $(CHECK_PAIRS)"
	@mkdir -p $(BUILD)/elab
	@status=0; \
	for pair in $(CHECK_PAIRS); do \
	  build=$${pair%%:*}; top=$${pair#*:}; \
	  log=$(BUILD)/elab/$$build-$$top.log; \
	  if $(call SYNTH_LINT,rtl/tcms_$$build.f,$$top) > $$log 2>&1; then \
	    echo "elab $$build $$top: ok"; \
	  else \
	    echo "elab $$build $$top: FAILED, see $$log"; cat $$log; status=1; \
	  fi; \
	done; \
	exit $$status

model:
	@if [ ! -f model/Makefile ]; then \
	  echo "model: there is no model/Makefile, so no protocol model ran" >&2; exit 1; \
	fi
	$(MAKE) -C model

# Synthesis of the large build of every block: the sketch, the stateful stage
# and the LPM lookup. Each fails on a negative setup slack.
synth: synth-sketch synth-salu synth-lpm

# Synthesize build $(1) with top $(2) into $(BUILD)/synth, as target $(3)
define SYNTH_BLOCK
	@if [ ! -f $(SYNTH_SCRIPT) ]; then \
	  echo "$(3): the synthesis script $(SYNTH_SCRIPT) does not exist yet, so nothing was synthesized" >&2; \
	  exit 1; \
	fi
	@mkdir -p $(BUILD)/synth
	$(call SYNTH_RUN,$(1),$(abspath $(BUILD))/synth,$(2)) 2>&1 | tee $(BUILD)/synth/synth_$(1).log
endef

synth-sketch:
	$(call SYNTH_BLOCK,large,tcms_top,$@)

synth-salu:
	$(call SYNTH_BLOCK,salu_large,tcms_salu_top,$@)

synth-lpm:
	$(call SYNTH_BLOCK,lpm_large,tcms_lpm_top,$@)

# Lay out each unit alone at the large build's widths, because the sketch
# and the LPM lookup are past the cell count that one layout run takes, then
# run the netlists of the small builds. A unit that holds other units leaves
# them out as black boxes (syn/boxes.mk). The stateful stage is laid out
# whole.
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	$(PYTHON) syn/pnr_summary.py $(PNR_DIR) $(PNR_UNITS) | tee $(PNR_DIR)/summary.txt || status=1; \
	$(MAKE) --no-print-directory gatesim || status=1; \
	exit $$status

pnr-unit:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME does not point to the layout flow, so $(PNR_UNIT) was not laid out" >&2; exit 1; \
	fi
	@rm -rf $(PNR_DIR)/$(PNR_UNIT)
	@mkdir -p $(PNR_DIR)/$(PNR_UNIT)
	@unit_dir=$(PNR_DIR)/$(PNR_UNIT); start=$$(date +%s); \
	echo "$(PNR_UNIT): synthesis"; \
	if ! $(call PNR_RUN_SYNTH,$(PNR_UNIT)) > $$unit_dir/synth.log 2>&1 \
	   || [ ! -s $$unit_dir/netlist/$(PNR_UNIT).v ]; then \
	  echo "$(PNR_UNIT): synthesis FAILED, see $$unit_dir/synth.log"; exit 1; \
	fi; \
	if [ -n "$(PNR_BOXES_$(PNR_UNIT))" ]; then \
	  echo "$(PNR_UNIT): cutting out $(PNR_BOXES_$(PNR_UNIT))"; \
	  mv $$unit_dir/netlist/$(PNR_UNIT).v $$unit_dir/netlist/$(PNR_UNIT).boxed.v; \
	  if ! $(PYTHON) syn/cut_boxes.py cut $$unit_dir/netlist/$(PNR_UNIT).boxed.v \
	       $(addprefix --box ,$(PNR_BOXES_$(PNR_UNIT))) --feed-buffer '$(PNR_FEED_BUFFER)' \
	       --output $$unit_dir/netlist/$(PNR_UNIT).v \
	       --record $$unit_dir/netlist/cut.json >> $$unit_dir/synth.log 2>&1; then \
	    echo "$(PNR_UNIT): cut FAILED, see $$unit_dir/synth.log"; exit 1; \
	  fi; \
	fi; \
	echo "$(PNR_UNIT): layout"; \
	if ! $(call PNR_RUN_LAYOUT,$(PNR_UNIT)) > $$unit_dir/layout.log 2>&1; then \
	  echo "$(PNR_UNIT): layout FAILED, see $$unit_dir/layout.log"; exit 1; \
	fi; \
	echo "$(PNR_UNIT): reference for equivalence"; \
	if ! $(call PNR_RUN_REF,$(PNR_UNIT)) > $$unit_dir/reference.log 2>&1; then \
	  echo "$(PNR_UNIT): reference FAILED, see $$unit_dir/reference.log"; exit 1; \
	fi; \
	if [ -n "$(PNR_BOXES_$(PNR_UNIT))" ]; then \
	  echo "$(PNR_UNIT): putting $(PNR_BOXES_$(PNR_UNIT)) back into the routed netlist"; \
	  if ! $(PYTHON) syn/cut_boxes.py restore $(call PNR_ROUTED_NETLIST,$(PNR_UNIT)) \
	       --output $$unit_dir/equiv/in/routed.v --record $$unit_dir/netlist/cut.json \
	       --box-modules $(call PNR_BOX_MODULES,$(PNR_UNIT)) \
	       >> $$unit_dir/reference.log 2>&1; then \
	    echo "$(PNR_UNIT): restore FAILED, see $$unit_dir/reference.log"; exit 1; \
	  fi; \
	else \
	  cp $(call PNR_ROUTED_NETLIST,$(PNR_UNIT)) $$unit_dir/equiv/in/routed.v; \
	fi; \
	echo "$(PNR_UNIT): equivalence of the routed netlist"; \
	( $(call PNR_RUN_EQUIV,$(PNR_UNIT)) ) > $$unit_dir/equiv.log 2>&1; equiv_status=$$?; \
	echo "exit: $$equiv_status" > $$unit_dir/equiv/result.txt; \
	echo "seconds: $$(( $$(date +%s) - start ))" > $$unit_dir/time.txt; \
	echo "$(PNR_UNIT): done, equivalence exit $$equiv_status"; \
	[ $$equiv_status -eq 0 ]

mutants:
	@if [ ! -f $(MUTANT_RUNNER) ]; then \
	  echo "mutants: $(MUTANT_RUNNER) does not exist yet, so no mutant ran" >&2; exit 1; \
	fi
	$(PYTHON) $(MUTANT_RUNNER) $(addprefix --table ,$(MUTANT_TABLES)) $(addprefix --list ,$(TEST_LISTS)) \
	  --build-dir $(BUILD)/mutants --jobs $(JOBS) $(if $(UNITS),--units '$(UNITS)') \
	  $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE)) \
	  $(if $(JOB_SLOTS),--slots $(JOB_SLOTS))

# Run every check and close with one count of tests, formal tasks and other checks. The tests,
# coverage and mutants share JOBS job slots, which are lock files in CI_DIR, and the proofs hold
# FORMAL_JOBS of them until they end. Lint and the synthesis lint run one process each, outside
# the slots. The tests' Verilator runs of the coverage builds are left to coverage, which runs
# them with coverage on, and the mutants start after the tests and take their verdicts on the
# unchanged design from them.
CI_DIR := $(BUILD)/ci
CI_SLOTS := $(CI_DIR)/slots
FORMAL_SLOTS := $(addprefix $(CI_SLOTS)/,$(shell seq 1 $(FORMAL_JOBS)))

ci:
	@start=$$(date +%s); passed=0; failed=0; \
	rm -rf $(CI_DIR); mkdir -p $(CI_SLOTS); \
	echo "CI on $(JOBS) job slots, $(FORMAL_JOBS) of them for the proofs"; \
	background() { \
	  name=$$1; shift; \
	  $(MAKE) --no-print-directory "$$@" > $(CI_DIR)/$$name.log 2>&1 & \
	  eval "$${name}_pid=$$!"; \
	}; \
	add_counts() { \
	  if [ -f $$2 ]; then read counts_passed counts_failed < $$2; \
	  else counts_passed=0; counts_failed=0; fi; \
	  if [ $$1 -ne 0 ] && [ $$counts_failed -eq 0 ]; then \
	    echo "CHECK FAIL $$3 runner"; counts_failed=1; \
	  fi; \
	  passed=$$((passed + counts_passed)); failed=$$((failed + counts_failed)); \
	}; \
	collect() { \
	  echo "=== $$1, log in $(CI_DIR)/$$1.log"; \
	  if wait $$2; then status=0; else status=1; fi; \
	  cat $(CI_DIR)/$$1.log; \
	  if [ $$status -eq 0 ]; then \
	    echo "CHECK PASS $$1"; passed=$$((passed + 1)); \
	  else \
	    echo "CHECK FAIL $$1"; failed=$$((failed + 1)); \
	  fi; \
	}; \
	echo "=== formal, coverage, lint and elab, started in the background with logs in $(CI_DIR)"; \
	$(foreach slot,$(FORMAL_SLOTS),flock $(slot)) $(MAKE) --no-print-directory formal \
	  FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_COUNTS=$(CI_DIR)/formal_counts > $(CI_DIR)/formal.log 2>&1 & \
	formal_pid=$$!; \
	background coverage coverage JOB_SLOTS=$(CI_SLOTS) VERILATOR_LEFT='$(COVERAGE_BUILDS)'; \
	background lint lint; \
	background elab elab; \
	echo "=== test"; \
	if $(MAKE) --no-print-directory test JOB_SLOTS=$(CI_SLOTS) TEST_COUNTS=$(CI_DIR)/test_counts \
	  TEST_RESULTS=$(CI_DIR)/test_results VERILATOR_LEFT='$(COVERAGE_BUILDS)'; \
	then test_status=0; else test_status=1; fi; \
	add_counts $$test_status $(CI_DIR)/test_counts test; \
	echo "=== mutants, started after the tests with their verdicts, log in $(CI_DIR)/mutants.log"; \
	background mutants mutants JOB_SLOTS=$(CI_SLOTS) MUTANT_BASELINE=$(CI_DIR)/test_results; \
	collect lint $$lint_pid; \
	collect elab $$elab_pid; \
	collect mutants $$mutants_pid; \
	collect coverage $$coverage_pid; \
	echo "=== formal, waiting for the proofs"; \
	if wait $$formal_pid; then formal_status=0; else formal_status=1; fi; \
	cat $(CI_DIR)/formal.log; \
	add_counts $$formal_status $(CI_DIR)/formal_counts formal; \
	echo "CI wall time: $$(( $$(date +%s) - start )) s on $(JOBS) job slots"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

versions:
	@for tool in $(TOOL_VERSIONS); do $$tool --version 2>&1 | head -n 1; done

clean:
	rm -rf $(BUILD)
