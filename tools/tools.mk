# Tool commands of the flow

# Version queries
TOOL_VERSIONS = poppy gatesyn laypnr eqcheck verilator slang sby klayout

# Lint
VERILATOR ?= verilator
SLANG ?= slang
LINT_VERILATOR = $(VERILATOR) --quiet --lint-only -Wall rtl/lint/verilator.vlt -f $(1) -f rtl/sim_models.f --top-module $(2)
LINT_SLANG = $(SLANG) --quiet -Werror -f $(1) -f rtl/sim_models.f --top $(2)

# Simulator. The test runner fills the fields in braces for each test.
SIM ?= poppy
ZLIB_LIB := $(basename $(shell $(CC) -print-file-name=libz.so))
# Each test holds one job slot, so it runs on one simulation and one build thread. With the
# simulator's default threads a short top-level test took 31 s of core time against 14 s.
SIM_THREADS ?= --threads 1 --build-threads 1
SIM_TEST = $(SIM) sim --timescale 1ns/1ps $(SIM_THREADS) -f {design} -f {models} -f {tb} --top {top} --seed {seed} {params} {init} {c} {plusargs}
SIM_TEST_PARAM = -G{name}={value}
SIM_TEST_INIT = --two-state=random:{seed} --two-state-module {module}
SIM_TEST_C = {file} -sv_lib $(ZLIB_LIB)

# Verilator runs of the same testbenches. They compile without optimization, because the top
# testbench is large and these runs are short: its build took about 7 minutes at the default
# level and about 2 minutes at -O0. Coverage sets its own levels.
VSIM_OPT = -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
VSIM_TEST_BUILD = $(VERILATOR) --binary --assert --timing --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique -j 4 $(VSIM_OPT) -f {design} -f {models} -f {tb} --top-module {top} {params} {c} --Mdir {dir}/obj -o sim
VSIM_TEST_PARAM = -G{name}={value}
VSIM_TEST_INIT =
VSIM_TEST_C = {file} -LDFLAGS -lz
VSIM_TEST_RUN = {dir}/obj/sim +verilator+seed+{seed} +verilator+rand+reset+2 {plusargs}

# Synthesis
SYNTH ?= gatesyn
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_RUN = $(SYNTH) $(SYNTH_SCRIPT) $(1) $(2) $(3)

# Synthesis lint: refuses latches, loops, and undriven or multiply driven nets
MACRO_MODELS := rtl/model/fakeregfile_128x64.sv
MACRO_MODULES := fakeregfile_128x64
# The clock-gate wrapper maps to this cell. Lint reads its model as trusted and
# keeps the cell a black box, so its latch is the one latch allowed. The cell is
# not named by --gate, because --no-latches refuses every gate so named.
CLOCK_GATE_CELL := ICGx1_ASAP7_75t_R
CLOCK_GATE_MODEL := rtl/model/ICGx1_ASAP7_75t_R.sv
SYNTH_LINT = $(SYNTH) lint --top $(2) --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACRO_MODULES)) \
  $(if $(CLOCK_GATE_MODULE),--ours $(CLOCK_GATE_MODEL) --blackbox $(CLOCK_GATE_CELL)) -f $(1)

# Router and equivalence checker
PNR ?= laypnr
EQUIV ?= eqcheck

# Coverage runs of the same testbenches. The coverage script fills the fields
# in braces: {cover} is the cover point file, {data} one test's data file.
# The run-once code is compiled without optimization, because at the default
# level the testbench classes alone take most of the build time. Each build is
# shared by every test of its testbench configuration. On the small build's top
# testbench, these levels took 665 s of core time to build and 407 s to run
# top_stress_small_1. With every level at -O0 the build took 296 s, but the same
# run had not finished after 733 s, so the tests' time outweighs the saving.
VERILATOR_COVERAGE ?= verilator_coverage
COV_OPT = -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
COV_BUILD = $(VSIM_TEST_BUILD) --coverage-line --coverage-user $(COV_OPT) {cover}
# The stateful stage's testbenches keep the levels of the Verilator test runs. On its small
# build's top testbench the levels above took 584 s of core time to build and 0.8 s to run
# salu_random_full_small_1, these 149 s and 4.5 s, and the stage's tests are all short.
COV_SALU_BUILD = $(VSIM_TEST_BUILD) --coverage-line --coverage-user {cover}
COV_PARAM = $(VSIM_TEST_PARAM)
COV_C = $(VSIM_TEST_C)
COV_RUN = $(VSIM_TEST_RUN) +verilator+coverage+file+{data}
COV_MERGE = $(VERILATOR_COVERAGE) --write {out} {inputs}
COV_ANNOTATE = $(VERILATOR_COVERAGE) --annotate {dir} --annotate-min 1 {data}

# Gate-level simulation
include tools/gatesim.mk

# Layout and equivalence
include tools/pnr.mk
