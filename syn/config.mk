# Layout of one unit of the large build for ASAP7
#
# PNR_UNIT selects the unit, PNR_NETLIST is its synthesized netlist and
# PNR_ROOT the repository.

export PLATFORM    = asap7
export DESIGN_NAME = $(PNR_UNIT)

# Sources, for synthesis: the large build of the unit's block
ifneq ($(filter tcms_salu_%,$(PNR_UNIT)),)
PNR_FILE_LIST = $(PNR_ROOT)/rtl/tcms_salu_large.f
else ifneq ($(filter tcms_lpm_%,$(PNR_UNIT)),)
PNR_FILE_LIST = $(PNR_ROOT)/rtl/tcms_lpm_large.f
else
PNR_FILE_LIST = $(PNR_ROOT)/rtl/tcms_large.f
endif
export VERILOG_FILES        = $(addprefix $(PNR_ROOT)/,$(filter rtl/%.sv,$(shell cat $(PNR_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(PNR_ROOT)/rtl
export VERILOG_DEFINES      = -DSYNTHESIS
export SYNTH_NETLIST_FILES  = $(PNR_NETLIST)
export SDC_FILE             = $(PNR_ROOT)/syn/constraints.sdc

# Slow and fast corners, each with the register-file tile
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file tiles, placed as macros
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# The platform's list without ICGx1, which the clock-gate wrapper
# instantiates. Override is needed because the platform sets the list after
# this file is read.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* \
  ICGx2_ASAP7_75t_R ICGx2p67DC_ASAP7_75t_R ICGx3_ASAP7_75t_R \
  ICGx4_ASAP7_75t_R ICGx4DC_ASAP7_75t_R ICGx5_ASAP7_75t_R \
  ICGx5p33DC_ASAP7_75t_R ICGx6p67DC_ASAP7_75t_R ICGx8DC_ASAP7_75t_R

# Black boxes, cut out after synthesis
include $(PNR_ROOT)/syn/boxes.mk
ifneq ($(PNR_BOXES_$(PNR_UNIT)),)
export SYNTH_BLACKBOXES = $(PNR_BOXES_$(PNR_UNIT))
endif

# Time the resets once they are buffered
export PRE_CTS_TCL = $(PNR_ROOT)/syn/reset_delays.tcl

# Per-corner figures for the summary
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/unit_report.tcl

# Floorplan. The scoreboard stages have over 2,000 ports each, so their pins
# take every track and their cores are less dense. The bank controller without
# its banks has about 20,000 ports, which set its die size. Its pins use M6
# and M7 besides M4 and M5, so a side of 180 um gives about 25,700 pin tracks.
# On M4 and M5 alone it needed 360 um, and the clock tree over that die was so
# skewed that the ports missed hold by up to 139 ps. At 210 um the clock tree
# of the bank controller with its sweep flag took 530 ps, and the hold repair
# of its feedthroughs ran out of buffers. At 180 um the tree takes 435 ps.
# The scoreboard without its stages has about 4,000 ports, and a side of
# 100 um gives 8,300.
# The sketch's core and top without their units hold a few gates and the
# wires between about 2,900 and 1,300 ports, which need sides of 36 and 16 um.
# The stateful stage holds 128 tiles of 281 um2 and about 4,000 um2 of logic.
# At 30% its die is about 370 um square, which holds the tile array of eight
# column pairs nine tiles high (339 by 334 um) with the logic in the channels.
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
ifneq ($(filter tcms_bank tcms_reporter tcms_salu_top tcms_lpm_direct tcms_lpm_segment tcms_lpm_route,$(PNR_UNIT)),)
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.50
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/macro_placement.tcl
else ifeq ($(PNR_UNIT),tcms_bank_ctrl)
export DIE_AREA      = 0 0 180 180
export CORE_AREA     = 2 2 178 178
export PLACE_DENSITY = 0.60
export IO_PLACER_H   = M4 M6
export IO_PLACER_V   = M5 M7
else ifeq ($(PNR_UNIT),tcms_scoreboard)
export DIE_AREA      = 0 0 100 100
export CORE_AREA     = 2 2 98 98
export PLACE_DENSITY = 0.60
else ifeq ($(PNR_UNIT),tcms_core)
export DIE_AREA      = 0 0 50 50
export CORE_AREA     = 2 2 48 48
export PLACE_DENSITY = 0.60
else ifeq ($(PNR_UNIT),tcms_top)
export DIE_AREA      = 0 0 30 30
export CORE_AREA     = 2 2 28 28
export PLACE_DENSITY = 0.60
else ifneq ($(filter tcms_sb_match tcms_sb_issue,$(PNR_UNIT)),)
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
else
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
endif
