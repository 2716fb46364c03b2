# Layout and equivalence of single units of the large build

PNR_EXE = $(shell command -v $(PNR))

# The sketch's units with its core and top, the stateful stage laid out
# whole, then the LPM lookup's units with its top
PNR_UNITS ?= tcms_intake tcms_hash tcms_scoreboard tcms_sb_tags tcms_sb_match tcms_sb_issue \
  tcms_bank_ctrl tcms_bank tcms_update tcms_epoch tcms_drain tcms_reporter tcms_regs \
  tcms_core tcms_top \
  tcms_salu_top \
  tcms_lpm_hash tcms_lpm_direct tcms_lpm_segment tcms_lpm_match tcms_lpm_route \
  tcms_lpm_engine tcms_lpm_regs tcms_lpm_top
PNR_CORES ?= 3
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_SYNTH_OPTIONS = -effort medium -goal speed

# One call of the layout flow for unit $(1), working in folder $(2). The
# floorplan hook has the port delays' virtual clock follow the clock tree.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(CURDIR)/tools/pnr_flow.mk \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR)/$(1)/$(2) \
  PNR_UNIT=$(1) PNR_ROOT=$(CURDIR) PNR_NETLIST=$(PNR_DIR)/$(1)/netlist/$(1).v \
  PNR_EQUIV_DIR=$(PNR_DIR)/$(1)/equiv PNR_REF=$(PNR_DIR)/$(1)/equiv/in/reference.v \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) PNR_TOOL=$(PNR) \
  SYNTH=$(SYNTH) PNR_SYNTH_OPTIONS='$(PNR_SYNTH_OPTIONS)' \
  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align_clocks.tcl \
  SYNTH_GATESYN_TCL=$(CURDIR)/tools/gatesyn_orfs.tcl \
  SYNTH_GATESYN_STAGES=$(PNR_DIR)/$(1)/equiv/in/stages

# Steps of one unit
PNR_RUN_SYNTH = $(call PNR_FLOW,$(1),synth) SYNTH_NETLIST_FILES= tcms-synth
PNR_RUN_LAYOUT = $(call PNR_FLOW,$(1),layout) finish
PNR_RUN_REF = $(call PNR_FLOW,$(1),synth) SYNTH_NETLIST_FILES= tcms-ref tcms-equiv-job
# Box modules that synthesis wrote beside the reference, with the name it gave
# each parameterized box
PNR_BOX_MODULES = $(PNR_DIR)/$(1)/equiv/in/reference.v.boxes
PNR_ROUTED_NETLIST = $(PNR_DIR)/$(1)/layout/results/asap7/$(1)/base/6_final.v
PNR_REPORTS = $(PNR_DIR)/$(1)/layout/reports/asap7/$(1)/base
PNR_RUN_EQUIV = cd $(PNR_DIR)/$(1)/equiv && $(EQUIV) --config job.yaml
