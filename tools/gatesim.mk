# Gate-level simulation of one synthesized build

# The small build keeps the netlist and the runs short. Besides the smoke
# test, the register test covers the register decode and its error responses,
# the report test a full report queue with markers waiting behind it, and the
# scan test random rounds with every clock gate held open by test_en_i.
GATESIM_BUILD ?= small
GATESIM_TESTS ?= top_smoke_small top_apb_regs_small top_rep_report_backpressure_small \
  top_scan_enable_small
GATESIM_DIR = $(BUILD)/gatesim
GATESIM_NETLIST = $(GATESIM_DIR)/tcms_top_$(GATESIM_BUILD).v
GATESIM_SOURCES = $(wildcard rtl/*.sv rtl/*.svh) rtl/tcms_$(GATESIM_BUILD).f \
  $(SYNTH_SCRIPT) syn/constraints.sdc

# Cell models of the platform, without timing. Its sequential file also
# defines the clock-gate cell, so the project's own model of that cell is
# read only when the platform lacks it.
CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_CELLS = $(sort $(wildcard $(CELL_MODEL_DIR)/*_RVT_*.v)) $(wildcard $(CELL_MODEL_DIR)/empty.v)
GATESIM_GATE_MODEL = $(if $(shell grep -l '^module $(CLOCK_GATE_CELL)\b' $(GATESIM_CELLS) 2>/dev/null),,$(CLOCK_GATE_MODEL))
GATESIM_LIBS = $(addprefix -v ,$(GATESIM_CELLS) $(GATESIM_GATE_MODEL) $(MACRO_MODELS))

# Netlist and RTL runs. The netlist carries no packages, so the testbench
# gets the build's configuration package and the common package.
GATE_SIM = $(SIM) sim --timescale 1ns/1ps -nospecify +incdir+rtl \
  rtl/tcms_cfg_pkg_$(GATESIM_BUILD).sv rtl/tcms_pkg.sv $(GATESIM_NETLIST) $(GATESIM_LIBS)
RTL_SIM = $(SIM) sim --timescale 1ns/1ps -f rtl/tcms_$(GATESIM_BUILD).f -f rtl/sim_models.f
GATESIM_TOP_TB = -f dv/gate/tb_tcms_top_netlist.f --top tb_tcms_top
GATESIM_RESET_TB = -f dv/gate/tb_tcms_gate_reset.f --top tb_tcms_gate_reset

# The stateful stage's small build. Its netlist runs the stage's top-level
# testbench without the probes bound into internal modules, and its own reset
# check. The tests cover the register map, random programs with and without
# gaps, CPU bubbles and resets under traffic.
SALU_GATESIM_BUILD ?= salu_small
SALU_GATESIM_LIST ?= dv/salu/tests.list
SALU_GATESIM_TESTS ?= salu_smoke_small salu_registers_small salu_random_full_small_2 \
  salu_random_gaps_small_1 salu_bubbles_small salu_reset_traffic_small_1
SALU_GATESIM_NETLIST = $(GATESIM_DIR)/tcms_salu_top_$(SALU_GATESIM_BUILD).v
SALU_GATESIM_CFG = rtl/salu/tcms_salu_cfg_pkg_$(patsubst salu_%,%,$(SALU_GATESIM_BUILD)).sv
SALU_GATESIM_SOURCES = $(wildcard rtl/salu/*.sv rtl/*.sv rtl/*.svh) \
  rtl/tcms_$(SALU_GATESIM_BUILD).f $(SYNTH_SCRIPT) syn/constraints.sdc
SALU_GATE_SIM = $(SIM) sim --timescale 1ns/1ps -nospecify +incdir+rtl \
  $(SALU_GATESIM_CFG) $(SALU_GATESIM_NETLIST) $(GATESIM_LIBS)
SALU_RTL_SIM = $(SIM) sim --timescale 1ns/1ps -f rtl/tcms_$(SALU_GATESIM_BUILD).f -f rtl/sim_models.f
SALU_GATESIM_TOP_TB = -f dv/salu/gate/tb_tcms_salu_netlist.f --top tb_tcms_salu_top
SALU_GATESIM_RESET_TB = -f dv/salu/gate/tb_tcms_salu_gate_reset.f --top tb_tcms_salu_gate_reset

# The LPM lookup's small build, run in the same way. Its tests cover the
# register map, every command, random commands under full-rate lookups and
# under lookups with gaps with every clock gate held open by test_en_i, the
# clear after reset with an access in its first cycle, and resets under
# traffic and in every phase of a command.
LPM_GATESIM_BUILD ?= lpm_small
LPM_GATESIM_LIST ?= dv/lpm/tests.list
LPM_GATESIM_TESTS ?= lpm_smoke_small lpm_registers_small lpm_commands_small \
  lpm_random_full_small_2 lpm_random_test_en_small lpm_reset_clear_small lpm_reset_traffic_small
LPM_GATESIM_NETLIST = $(GATESIM_DIR)/tcms_lpm_top_$(LPM_GATESIM_BUILD).v
LPM_GATESIM_CFG = rtl/lpm/tcms_lpm_cfg_pkg_$(patsubst lpm_%,%,$(LPM_GATESIM_BUILD)).sv
LPM_GATESIM_SOURCES = $(wildcard rtl/lpm/*.sv rtl/*.sv rtl/*.svh) \
  rtl/tcms_$(LPM_GATESIM_BUILD).f $(SYNTH_SCRIPT) syn/constraints.sdc
LPM_GATE_SIM = $(SIM) sim --timescale 1ns/1ps -nospecify +incdir+rtl \
  $(LPM_GATESIM_CFG) $(LPM_GATESIM_NETLIST) $(GATESIM_LIBS)
LPM_RTL_SIM = $(SIM) sim --timescale 1ns/1ps -f rtl/tcms_$(LPM_GATESIM_BUILD).f -f rtl/sim_models.f
LPM_GATESIM_TOP_TB = -f dv/lpm/gate/tb_tcms_lpm_netlist.f --top tb_tcms_lpm_top
LPM_GATESIM_RESET_TB = -f dv/lpm/gate/tb_tcms_lpm_gate_reset.f --top tb_tcms_lpm_gate_reset

# A run passes on exit 0 with its pass line and no error line. A run without
# a limit in the test list stops after GATESIM_LIMIT seconds.
GATESIM_LIMIT ?= 600
GATESIM_JUDGE = grep -q '^TEST PASSED' $(1) && ! grep -Eq '^(ERROR|FATAL)|TEST FAILED' $(1)

.PHONY: gatesim gatesim-netlist

gatesim-netlist: $(GATESIM_NETLIST) $(SALU_GATESIM_NETLIST) $(LPM_GATESIM_NETLIST)

# Synthesize build $(1) with top $(2) into the netlist $@
define GATESIM_SYNTH
	@mkdir -p $(GATESIM_DIR)
	@echo "gatesim: synthesizing the $(1) build"
	@rm -f $@
	@start=$$(date +%s); \
	if ! $(call SYNTH_RUN,$(1),$(abspath $(GATESIM_DIR)),$(2)) > $(GATESIM_DIR)/synth_$(1).log 2>&1; then \
	  echo "gatesim: synthesis failed, see $(GATESIM_DIR)/synth_$(1).log" >&2; rm -f $@; exit 1; \
	fi; \
	echo "gatesim: synthesis done in $$(( $$(date +%s) - start )) s"
	@[ -s $@ ] || { echo "gatesim: synthesis wrote no netlist $@" >&2; exit 1; }
endef

$(GATESIM_NETLIST): $(GATESIM_SOURCES)
	$(call GATESIM_SYNTH,$(GATESIM_BUILD),tcms_top)

$(SALU_GATESIM_NETLIST): $(SALU_GATESIM_SOURCES)
	$(call GATESIM_SYNTH,$(SALU_GATESIM_BUILD),tcms_salu_top)

$(LPM_GATESIM_NETLIST): $(LPM_GATESIM_SOURCES)
	$(call GATESIM_SYNTH,$(LPM_GATESIM_BUILD),tcms_lpm_top)

# Run the netlist tests, then the reset check on the netlist and on the RTL.
# Each netlist test takes its seed, DPI-C file, plusargs and wall-time limit
# from the test list but not its random start state, so the netlist starts
# unknown. A test missing from the list, or of another build or testbench,
# fails the target. The stateful stage and the LPM lookup follow in the same way.
gatesim: $(GATESIM_NETLIST) $(SALU_GATESIM_NETLIST) $(LPM_GATESIM_NETLIST)
	@if [ ! -d "$(CELL_MODEL_DIR)" ] || [ -z "$(GATESIM_CELLS)" ]; then \
	  echo "gatesim: no cell models in '$(CELL_MODEL_DIR)' (is FLOW_HOME set?)" >&2; exit 1; \
	fi
	@status=0; \
	run() { \
	  label=$$1; limit=$$2; log=$(GATESIM_DIR)/$$1.log; shift 2; \
	  echo "gatesim: $$label running"; \
	  start=$$(date +%s); \
	  echo "$$ $$*" > $$log; \
	  timeout --kill-after=10 $$limit "$$@" >> $$log 2>&1; code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$code -eq 0 ] && $(call GATESIM_JUDGE,$$log); then \
	    echo "gatesim: $$label PASS in $$seconds s"; \
	  elif [ $$code -eq 124 ]; then \
	    echo "gatesim: $$label FAIL, stopped at its limit of $$limit s, see $$log"; status=1; \
	  else \
	    echo "gatesim: $$label FAIL (exit $$code) in $$seconds s, see $$log"; \
	    grep -E -m 3 '^(ERROR|FATAL)|TEST FAILED' $$log; status=1; \
	  fi; \
	}; \
	listed() { \
	  test=$$1; list=$$2; build=$$3; top=$$4; shift 4; \
	  line=$$(awk -v name=$$test '$$1 == name' $$list); \
	  set -- $$line "--" "$$@"; \
	  if [ "$$1" != "$$test" ] || [ "$$2" != "$$build" ] || [ "$$3" != "$$top" ]; then \
	    echo "gatesim: netlist_$$test FAIL, not a $$top test of the $$build build in $$list"; \
	    status=1; return; \
	  fi; \
	  seed=$$5; limit=$(GATESIM_LIMIT); options=""; shift 6; \
	  while [ "$$1" != "--" ]; do \
	    case $$1 in \
	      c=*) options="$$options $${1#c=} -sv_lib $(ZLIB_LIB)";; \
	      timeout=*) limit=$${1#timeout=};; \
	      +*) options="$$options $$1";; \
	    esac; \
	    shift; \
	  done; \
	  shift; \
	  run netlist_$$test $$limit "$$@" --seed $$seed $$options; \
	}; \
	for test in $(GATESIM_TESTS); do \
	  listed $$test $(TEST_LIST) $(GATESIM_BUILD) tb_tcms_top $(GATE_SIM) $(GATESIM_TOP_TB); \
	done; \
	run netlist_reset_$(GATESIM_BUILD) $(GATESIM_LIMIT) $(GATE_SIM) $(GATESIM_RESET_TB); \
	run rtl_reset_$(GATESIM_BUILD) $(GATESIM_LIMIT) $(RTL_SIM) $(GATESIM_RESET_TB); \
	for test in $(SALU_GATESIM_TESTS); do \
	  listed $$test $(SALU_GATESIM_LIST) $(SALU_GATESIM_BUILD) tb_tcms_salu_top $(SALU_GATE_SIM) $(SALU_GATESIM_TOP_TB); \
	done; \
	run netlist_reset_$(SALU_GATESIM_BUILD) $(GATESIM_LIMIT) $(SALU_GATE_SIM) $(SALU_GATESIM_RESET_TB); \
	run rtl_reset_$(SALU_GATESIM_BUILD) $(GATESIM_LIMIT) $(SALU_RTL_SIM) $(SALU_GATESIM_RESET_TB); \
	for test in $(LPM_GATESIM_TESTS); do \
	  listed $$test $(LPM_GATESIM_LIST) $(LPM_GATESIM_BUILD) tb_tcms_lpm_top $(LPM_GATE_SIM) $(LPM_GATESIM_TOP_TB); \
	done; \
	run netlist_reset_$(LPM_GATESIM_BUILD) $(GATESIM_LIMIT) $(LPM_GATE_SIM) $(LPM_GATESIM_RESET_TB); \
	run rtl_reset_$(LPM_GATESIM_BUILD) $(GATESIM_LIMIT) $(LPM_RTL_SIM) $(LPM_GATESIM_RESET_TB); \
	exit $$status
