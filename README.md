# Titania-CMS

Titania-CMS is a flow-telemetry sketch for the egress side of a data-center switch port. It counts packets or bytes per 128-bit flow key in a count-min sketch with conservative update, reports heavy hitters once per epoch, and swaps between two copies of its counters without stopping the traffic, so the finished epoch can be written to memory and cleared while the next one counts. It is written in SystemVerilog for one 400 MHz clock and targets ASAP7.

The repository also holds two companion blocks, each usable alone and sharing only the generic wrappers with the sketch: a stateful register-array stage for a match-action pipeline, released at version 1.0, and an algorithmic longest-prefix-match lookup with hitless update, complete in RTL, tested and laid out but not yet signed off. Each is described in its own section below.

The sketch is at version 1.2. Version 1.1 added a scan test enable (`test_en_i`) and a layout of every unit to version 1.0, and version 1.2 starts the memory clear after reset on the first edge after the release, so a sketch held in reset with its clock running writes no counter tile and enables no pipeline register or clock gate. Each figure below names the make target that measured it and the version it was measured on where that is not 1.2. The results of `make test` have the same values on all three versions.

```
 s_axis (per lane) ─► intake ─► hash ─► scoreboard ─► bank controller ─► update engine ─┐
   key, weight        mask,     CRC-32    issue queue,   2 copies x banks    min, add,     │
                      skid,     per row   P and I,       of register-file   compare,      │
                      key FIFO            hazards, tags  tiles, cache ways   forward       │
                         │                     ▲                                          │
                         │                     └──────── commit, results ◄────────────────┘
                         └───────────── keys in acceptance order ──────────► reporter ─► m_axis (reports)
 epoch_tick_i, timer, CMD ─► epoch manager ─► marker ─► flush ─► drain ─► m_axi (AXI4 writes)
 APB4 ◄─► registers ─► irq_o
```

## Features

- Two builds from one source: large (two lanes, four rows of 16,384 counters in 16 banks per row) and small (one lane, three rows of 8,192 counters in four banks per row).
- Conservative update with saturation at 2^32-1. Counters, estimates, reports and drained images equal the sequential application of the accepted updates, lane 0 first.
- One CRC-32 per row with its own standard polynomial and seed. Row 0 equals zlib's `crc32`.
- Hazard scoreboard with folds of identical index tuples, forwarding from the commit stages and a four-way write-back cache in front of every bank.
- Double-buffered counters with a hitless swap from a timer, a register command or an external tick, held and merged swaps, and a drain over a 128-bit AXI4 master in 16-beat bursts that clears the copy, and skips the reads and clears of regions that no update touched.
- Heavy-hitter reports over AXI4-Stream with a 64-entry per-epoch filter that replaces its oldest entry when full, so no first report is lost.
- APB4 registers with a staged epoch configuration (`CMD.APPLY`), interrupt and counters, and a C header in `sw/tcms_regs.h`.
- Low power: the wide register groups and the queue storage run on gated clocks (482 ASAP7 clock gates in the large build), every gated register keeps its own enable, the report FIFO sits in register-file tiles and the key FIFO is sized to the keys the pipeline can hold.

## Ports

| Port | Direction | Width | Use |
|---|---|---|---|
| `clk_i` | in | 1 | Clock, 400 MHz |
| `rst_ni` | in | 1 | Active-low reset, asserted asynchronously |
| `test_en_i` | in | 1 | Scan test enable, opens every clock gate, low in functional operation |
| `s_axis_*` | in, `tready` out | 128-bit key and 16-bit weight per lane | Updates, AXI4-Stream, one port per lane |
| `m_axis_*` | out, `tready` in | 192 | Heavy-hitter reports, AXI4-Stream |
| `m_axi_aw*`, `m_axi_w*`, `m_axi_b*` | out, ready and response in | 128-bit data | Drain, AXI4 write master in 16-beat bursts |
| `paddr_i` to `pslverr_o` | APB4 slave | 32-bit data, 12-bit address | Registers |
| `epoch_tick_i` | in | 1 | External epoch tick, asynchronous |
| `irq_o` | out | 1 | Interrupt, active high |

The behaviour at the ports and registers is specified in `doc/interface.rst`. The design is described in `doc/design.rst`.

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build with its top (`CHECK_PAIRS`) |
| `make test` | Every test of the test lists (`TEST_LISTS`, by default `dv/tests.list`, `dv/salu/tests.list` and `dv/lpm/tests.list`) in the simulator, in parallel |
| `make elab` | Synthesis lint of each build: no latch other than the clock-gate cell, no loop, undriven or multiply driven net |
| `make coverage` | Line, branch and cover-point coverage in Verilator, of the tests named in the coverage document |
| `make formal` | SymbiYosys proofs of the update core and of the stateful stage at their formal builds' size |
| `make mutants` | The mutant tables of deliberate test bugs (`MUTANT_TABLES`), for the units whose tests pass |
| `make ci` | lint, test, elab, coverage, mutants and formal on job slots shared between them, one per core, closing with one `N passed, N failed` line |
| `make synth` | Synthesis of the large build of every block for ASAP7 at 2.5 ns, slow corner, failing on a negative setup slack (`make synth-sketch`, `make synth-salu` and `make synth-lpm` run one block each) |
| `make pnr` | Layout and equivalence of every unit of the sketch's and the LPM lookup's large builds and of the whole stateful stage, a summary that fails any unit that misses a limit, and the gate-level simulation (`make gatesim`) |
| `make gatesim` | Synthesis of the small build of every block, and its netlist runs from unknown state: top-level tests and a reset check of each |
| `make formal-deep` | The deeper proofs that take too long for `make ci` |
| `make model` | The Murphi models of the pipeline and the epoch handshake (runs for about 15 minutes) |

The test command is `make ci`, which `.ci/run` runs on a clean clone after installing its packages. Which tool runs each step, and their versions, is in `tools/README.rst`.

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with the file lists `tcms_large.f`, `tcms_small.f` and `tcms_formal.f`, and those of the stateful stage, `tcms_salu_*.f`, and of the LPM lookup, `tcms_lpm_*.f` |
| `rtl/salu/` | RTL and packages of the stateful stage |
| `rtl/lpm/` | RTL and packages of the LPM lookup |
| `rtl/model/` | Simulation models of the register-file tile and the clock-gate cell |
| `dv/` | Testbenches (`top`, `core`, `unit`, `common`, `gate`), the reference model (`model`), mutants and test inputs (`tests/cases`) |
| `dv/salu/` | The stateful stage's reference model, testbenches, test list and mutant table |
| `dv/lpm/` | The LPM lookup's reference model, testbenches, test list and mutant table |
| `doc/` | Interface specification, design guide, design review, test plan, coverage, formal proofs, model checking, mutants |
| `doc/salu/` | The stateful stage's interface specification, design guide, design review and test plan |
| `doc/lpm/` | The LPM lookup's interface specification, design guide, design review and test plan |
| `formal/` | SymbiYosys harness, sequential model and properties of the update core |
| `syn/` | Timing constraints, layout configuration and the layout report reader |
| `model/` | Murphi models |
| `sw/` | Register headers of the sketch (`tcms_regs.h`), the stateful stage (`tcms_salu_regs.h`) and the LPM lookup (`tcms_lpm_regs.h`) |
| `tools/` | Tool commands and notes |

## Measured results

Each figure is printed by the test named, which fails when its limit is missed. The tests run under `make test`.

| Figure | Requirement | Measured | Test |
|---|---|---|---|
| Large build, updates per cycle, uniform keys over one million flows | at least 1.5 | 1.769 | `top_throughput_uniform` |
| Large build, updates per cycle, Zipf 1.1 over 100,000 flows | at least 1.5 | 1.796 | `top_throughput_zipf` |
| Small build, updates per cycle, uniform keys | at least 0.95 | 0.999 | `top_throughput_uniform_small` |
| Small build, updates per cycle, Zipf 1.1 | at least 0.95 | 0.997 | `top_throughput_zipf_small` |
| Large build, SRAM write enables per update, Zipf 1.1 | at most 2.0 | 1.650 | `top_throughput_zipf` |
| RAM, register and clock-gate enables after 32 idle cycles, also after a timer swap while idle | none | none | `top_idle` |
| RAM, register and clock-gate enables on edges with `rst_ni` low and the clock running, from power-up, in mid-traffic and with every port driven (interface specification, Reset) | none | none | `top_reset_hold`, `top_reset_hold_small` |
| Large drain, cycles at 200 ns response latency | at most 20,000 | 16,467 | `top_drain_cycles` |
| Input stall per swap, cycles | at most 2 | 1 | `top_swap_stall` |

Synthesis of the large build by `make synth-sketch`, which `make synth` runs (2.5 ns clock, ASAP7 slow corner, register-file tiles as macros, before layout). The first column is the last version without clock gates, kept to show what the gates and the new queue storage changed:

| Figure | Without clock gates | Version 1.0 | Version 1.1 | Version 1.2 |
|---|---|---|---|---|
| Cells | 308,214 | 272,353 | 273,231 | 272,654 |
| Register-file tiles | 512 | 518 | 518 | 518 |
| Flip-flops | 48,609 | 38,704 | 38,704 | 38,705 |
| Clock gates | none | 482 | 482 | 482 |
| Area | 183,813 um² | 179,801 um² | 179,960 um² | 180,135 um² |
| Setup timing at 2.5 ns | met | met, worst slack 1,011 ps (APB read data) with the synthesis estimate of wires, clock tree and port buffers, and a period of 1,090 ps by that estimate, set by the path from stage A to stage B of the update engine | met, worst slack 1,003 ps (APB read data), and a period of 1,103 ps by the same estimate, set by the same path | met, worst slack 1,090 ps (APB read data), and a period of 1,042 ps by the same estimate, set by the same path |

Layout by `make pnr` (synthesis, then placement and routing under the stock OpenROAD flow scripts for the ASAP7 platform, at 2.5 ns with the WC and BC corners, from one configuration `syn/config.mk` and one constraints file `syn/constraints.sdc`). The large build, about 273,000 cells with 518 tiles, is past what one layout run takes, so its units are laid out one at a time at the large build's widths: the intake with its skid buffers and key FIFO, the hash, the scoreboard's issue queue and window, its tag unit and its match and issue stages, the bank controller, one bank with its eight tiles placed as macros, the update engine with its A–B loop of two slots and four rows, the epoch manager, the drain, the reporter with its 64-entry filter and its six report FIFO tiles placed as macros, and the registers. The scoreboard and the bank controller are synthesized with the units they contain (its three stages, and the 64 banks) as black boxes, whose pins become ports of the layout (`syn/boxes.mk`), and the boxes are put back into the routed netlist for the equivalence check. The connecting logic of `tcms_core` (the idle term) and of `tcms_top` (the key slices) is laid out in the same way, with every unit that they contain as a box, so those two layouts hold little more than the wires from box pins to ports. Every port but the clock has a minimum and a maximum delay, the asynchronous epoch tick included, whose false path into its synchronizer leaves its delays unused. Every routed netlist is proved equal to its RTL. Slack is the worst value in ps, and no unit has a negative total. Every row is from one run of plain `make synth` and then plain `make pnr` on version 1.2 from a clean checkout, which passed in 127 s and 61 minutes on 8 cores that a run of `.ci/run` and two gate-level runs shared for its first half.

| Unit | Cells (clock gates) | Area um² | Routed nets | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Power WC / BC mW | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|
| `tcms_intake` | 22,182 (33) | 3,242 | all 22,619 | 0 | 1,102 | 9 | 1,254 | 3 | 0.96 / 1.53 | proved |
| `tcms_hash` | 5,446 (3) | 770 | all 5,869 | 0 | 1,552 | 42 | 1,726 | 35 | 1.55 / 2.60 | proved |
| `tcms_scoreboard` (without its stages) | 13,551 (22) | 1,742 | all 14,942 | 0 | 1,307 | 23 | 1,356 | 14 | 2.72 / 4.48 | proved |
| `tcms_sb_tags` | 35,730 (64) | 4,792 | all 36,373 | 0 | 668 | 27 | 1,031 | 12 | 2.69 / 4.35 | proved |
| `tcms_sb_match` | 11,321 (2) | 1,195 | all 13,063 | 0 | 1,472 | 29 | 1,669 | 21 | 0.56 / 0.91 | proved |
| `tcms_sb_issue` | 7,633 (14) | 888 | all 8,167 | 0 | 1,097 | 25 | 1,256 | 18 | 0.17 / 0.26 | proved |
| `tcms_bank_ctrl` (without its banks) | 74,662 (4) | 7,651 | all 83,993 | 0 | 673 | 37 | 998 | 17 | 3.84 / 6.14 | proved |
| `tcms_bank` (8 tiles) | 2,105 (4) | 2,500 | all 2,751 | 0 | 1,492 | 37 | 1,670 | 46 | 18.5 / 18.7 | proved |
| `tcms_update` | 23,870 (8) | 2,901 | all 24,940 | 0 | 1,083 | 41 | 1,430 | 12 | 2.83 / 4.63 | proved |
| `tcms_epoch` | 546 (0) | 68 | all 590 | 0 | 1,206 | 39 | 1,340 | 31 | 0.048 / 0.078 | proved |
| `tcms_drain` | 7,924 (8) | 990 | all 9,279 | 0 | 1,230 | 24 | 1,332 | 32 | 0.84 / 1.38 | proved |
| `tcms_reporter` (6 tiles) | 62,280 (68) | 10,371 | all 63,019 | 0 | 1,048 | 61 | 1,194 | 22 | 18.7 / 21.6 | proved |
| `tcms_regs` | 4,909 (0) | 723 | all 5,077 | 0 | 1,028 | 14 | 1,238 | 40 | 0.65 / 1.06 | proved |
| `tcms_core` (without its units) | 12 (0) | 1 | all 1,374 | 0 | 1,353 | 100 | 1,430 | 100 | below 0.001 | proved |
| `tcms_top` (without its units) | 9 (0) | 1 | all 480 | 0 | 1,367 | 100 | 1,440 | 100 | below 0.001 | proved |

The tile write mask of each RAM wrapper, which the netlist as written drives from one gate per half to 128 tile pins (-2,912 ps when timed unbuffered after `make synth` of version 1.0), is buffered in the bank layout and meets setup with 1,596 ps at WC and 1,726 ps at BC. The report FIFO writes whole words, so the reporter's tile masks are tied and have no timed path. Power uses the flow's default switching activity.

The bank controller and the scoreboard without their boxes have about 20,000 and 4,000 ports, and the core and the top about 2,900 and 1,300, so their dies are sized by their pins, which the bank controller places on M4 to M7. With pins on M4 and M5 alone it needed a die of 360 um, and there it missed hold by 66 ps at WC and 139 ps at BC, because of the clock skew over that die. Version 1.1 met every limit on a die of 210 um. On version 1.2 the same die gave a clock tree of 11 levels and 530 ps, against 9 levels and 430 ps before, and the hold repair of the feedthroughs to the cut-out banks ran out of buffers, leaving -19 ps at WC and -94 ps at BC. A die of 180 um gave a tree of 430 ps and the row above.

## Verification

One transaction-level reference model (`dv/model`), written from the specification, predicts counters, estimates, reports, drained images and register counters. The IEEE row of the hash is checked against zlib's `crc32` through DPI-C. The block-level testbench (`dv/top`) drives both lanes with random gaps, an APB master, an AXI4 memory with random latency, backpressure and injected SLVERR, and a report sink with backpressure, and checks every drained image, report and estimate bit for bit, the count-min bounds and the error bound e^-d. Besides directed tests, it runs a random stress test that mixes traffic, report backpressure, drain errors, register traffic, swaps from every source and resets of one to eight cycles. The memory model can also answer with any response code, make every address or beat wait, and hold `AWREADY` until a burst's data is offered, which AXI4 allows. The update core has its own testbench (`dv/core`), which also runs the concurrent versions of the formal properties, and the hash, drain, reporter, update engine, registers, epoch manager and the shared FIFOs, skid buffer and RAM wrappers have unit tests. Tests start from a random register state with assertions on.

| Check | Result | Command |
|---|---|---|
| Tests in `dv/tests.list` | 195 listed, all required, all passing in one run of `make ci`, with the tests marked for Verilator run there under coverage | `make test` |
| Line coverage of the RTL (Verilator blocks) | 100% (382 of 382) | `make coverage` |
| Branch coverage of the RTL | 99.7% (327 of 328), 15 waived points with reasons in `dv/coverage_waivers.txt` | `make coverage` |
| Test-plan cover points (`doc/test_plan.rst`) | all 56 hit | `make coverage` |
| Mutants (30 deliberate one-line faults, `doc/mutants.rst`) | 29 killed, 1 proved equivalent, none survived | `make mutants` |
| SymbiYosys proofs of the update core at the formal build's size (two lanes, two rows of eight 8-bit counters, `doc/formal.rst`): results equal the sequential model (free input, depth 12; two updates and one marker, depth 18), nothing lost or doubled across swaps (free input, depth 16), progress (free input, depth 34), RAM and queue bounds (unbounded), 13 cover points | all pass on version 1.2, 460 s for the six tasks on three job slots beside the other checks of the 6-core run of `make ci` below | `make formal` |
| Deeper proofs: swap to depth 17 and two updates to depth 22 | both pass on version 1.1, not run on version 1.2 | `make formal-deep` |
| Gate-level run of the small build's netlist from unknown state at zero delay (`top_smoke_small`, `top_apb_regs_small`, `top_rep_report_backpressure_small` and `top_scan_enable_small`, and a reset check on the netlist and on the RTL: every control output known after a reset from unknown values, then no tile read or write and no clock-gate enable on any of 256 edges with `rst_ni` low) | all four tests pass, both reset checks pass | `make gatesim` |
| Murphi models of the pipeline and the epoch handshake (`doc/model_check.rst`) | all four pass | `make model` |

## Stateful stage

The stateful stage is one stage of a switch's match-action pipeline. It holds an array of 64-bit words in register-file tiles and runs one of eight programmable register actions on one entry of that array for every request: it reads the entry, evaluates two conditions, updates the entry through four predicated ALUs, writes it back and returns a 32-bit result and a predicate, all at one fixed latency of 6 cycles and at one request per clock. Typical uses are per-flow counters and timestamps, Bloom filters, sequence-number checks, flowlet gaps and token state. Its top is `tcms_salu_top`, its ports and registers are specified in `doc/salu/interface.rst` and its design is described in `doc/salu/design.rst`. It is released at version 1.0. Its measured results, sign-off checks and layout are below, and its open points are in the known issues.

```
 req_* ─► input reg ─► decode (D) ─► hazard (R) ─► array tiles ─► execute (M, X, W, H) ─► rsp_*
           ready reg    programs,     compares,     read, write,   candidate, ALU loop,
                        APPLY         read skip,    clear          write combining
                          ▲           forward sel                     │
 APB4 ◄─► registers ─► access (CPU read, write, read-and-clear, fill, bubbles) ◄──┘
           │
           └─► irq_o
```

- Three builds: large (16,384 words, 20-bit index), small (2,048 words, 17-bit index) and formal (8 words, two programs, for proofs).
- Entries of 1, 8, 16, 32 or 64 bits packed into words, a region per program, and overlapping regions of one width for several programs on the same entries.
- Two condition units with six compares and four predicated ALUs with eleven opcodes, saturating add and subtract among them, at every entry width, and an output select with its own truth table.
- Results equal the sequential order of entry into the pipeline for every dependence, with forwarding at distances 1, 2 and 3 and a history register, so no dependence costs a cycle.
- Hitless program changes through a staging copy (`CMD.APPLY`), with a three-cycle window only for changes that move a region.
- CPU read, write, read-and-clear and fill through the pipeline in free cycles, with one bubble after `CPU_WAIT` cycles.
- Low power: only the addressed tile is enabled, no read for a forwarded field, one write for a run of requests on one word, none for an unchanged word, and 11 clock gates with their own enables on every gated register.
- APB4 registers with counters of requests, memory reads and writes, errors and bubbles, an interrupt and a C header in `sw/tcms_salu_regs.h`.
- A clear of the array after reset, started on the first edge after the release, so a stage held in reset with its clock running makes no SRAM, register or clock-gate enable.

Each figure is printed by the test named, which fails when its requirement is missed. The tests run under `make test`.

| Figure | Requirement | Measured | Test |
|---|---|---|---|
| Requests per cycle, 1,000,000 requests of random programs and Zipf 1.1 indices, large build | 1, ready low only for bubbles and `APPLY` windows | 1.000000, ready never low | `salu_target_throughput_zipf` |
| Requests per cycle, 1,000,000 requests on one entry | 1 | 1.000000, ready never low | `salu_target_one_entry` |
| Latency of every request | exactly L, at most 8 | 6 for all 1,000,000 responses | `salu_target_throughput_zipf`, `salu_target_one_entry` |
| CPU access under full load, `CPU_WAIT` of 0, 1, 16 and 255 | one bubble, done within `CPU_WAIT` + 10 cycles | one bubble each, done in `CPU_WAIT` + 7 cycles | `salu_target_cpu_wait` |
| RAM reads and writes, 1,000,000 requests on one entry | one read and one write | one read and one write | `salu_target_one_entry` |
| RAM reads and writes on the random workload | equal to the specification's rules | equal, by the counters and by the wrapper's enables (987,281 reads and 225,744 writes on the Zipf run) | `salu_target_throughput_zipf`, `salu_target_reads_writes` |
| RAM, register and clock-gate enables after 16 idle cycles | none | none | `salu_target_idle` |

Synthesis of the large stage by `make synth-salu` (2.5 ns clock, ASAP7 slow corner, register-file tiles as macros, before layout), on version 1.0:

| Figure | Value |
|---|---|
| Cells | 30,947 |
| Register-file tiles | 128 |
| Flip-flops | 3,624 |
| Clock gates | 11 |
| Area | 39,403 um², 35,224 of them in the tiles |
| Setup timing at 2.5 ns | met, worst slack 1,010 ps (APB read data), with a period of 1,071 ps by the synthesis estimate of wires, clock tree and port buffers. The X-stage loop from the X record into W has about 1,335 ps of slack |

`make pnr` lays out the large stage whole after the sketch's units, from its own file list and the same configuration and constraints (2.5 ns, WC and BC corners, a minimum and a maximum delay on every port but the clock, which the summary checks). Its 128 tiles are placed as macros in eight column pairs nine tiles high, by the tile rule of the bank, on a die of 370 um square (30% utilization). The first run left over 100 router violations at each unmirrored tile whose pin had an M4 grid line 21 nm inside its edge, so the rule now also keeps grid lines clear of the last 6 nm of the pin. The second run gave the row below, in 460 s on four cores (`make pnr-unit PNR_UNIT=tcms_salu_top PNR_CORES=4`). Its cells include 589 clock buffers and 2,026 hold buffers that the router added. Each tile write mask meets setup with 880 ps at WC and 1,693 ps at BC. Slack is the worst value in ps, and no corner has a negative total.

| Unit | Cells (clock gates) | Area um² | Routed nets | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Power WC / BC mW | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|
| `tcms_salu_top` (whole, 128 tiles) | 40,917 (11) | 41,053 | all 49,152 | 0 | 533 | 56 | 902 | 25 | 296 / 298 | proved |

The worst setup path at WC runs from `paddr_i` to `prdata_o` through both 500 ps port delays, and the worst path between registers has 761 ps (the tile read data into the X stage). Power uses the flow's default switching activity, of which the tiles take most.

The stage has one transaction-level reference model (`dv/salu/model`), written from its specification without reading the RTL. The top-level testbench (`dv/salu/top`) drives requests at full rate and with random gaps, checks every response at exactly 6 cycles and `req_ready_o` in every cycle against the model, runs an APB master with CPU commands, fills and `APPLY`s under traffic, resets in mid-traffic and with the clock running through a long reset, with an access in the first cycle after reset, starts from a random register state with assertions on, and compares the whole array and the counters with the model at the end of every test. The concurrent versions of the stage's proofs are bound to it in every test. The execute unit's datapath has its own testbench that sweeps every opcode, compare and width with corner operands. The review findings of the stage's plan each have a required test or proof (`doc/salu/design_review.rst`), and an RTL review added directed tests of its own. The test plan is `doc/salu/test_plan.rst` and the proofs are described in `doc/salu/formal.rst`.

| Check | Result | Command |
|---|---|---|
| Tests in `dv/salu/tests.list` | 83 listed, all required, all passing in the runs of `.ci/run` below, the two marked for Verilator run there under coverage | `make test` |
| Line coverage of `rtl/salu/` (Verilator blocks) | 94.4% (151 of 160). The nine lines not counted are the arms of one function of the registers that end in `return`, which `salu_registers` runs and checks but Verilator counts as never entered | `make coverage` |
| Branch coverage of `rtl/salu/` | 100% (103 of 103), 3 waived points with reasons in `dv/salu/coverage_waivers.txt` | `make coverage` |
| Test-plan cover points of the stage | all 38 hit | `make coverage` |
| SymbiYosys proofs of the formal build (8 words, 2 programs): responses, CPU read data and `STATUS.BUSY` equal the sequential model (free input, depth 19), `CMD` refusals equal the model's (depth 15), ALU results stay within their width (depth 2), CPU operations complete within `CPU_WAIT` + L + 4 for `CPU_WAIT` of 0 to 3 and `req_ready_o` is low only in the stated cases (unbounded), no tile word is read in the cycle in which a write or the clear reaches it (unbounded), 12 cover points | all pass, 7 tasks, 516 s of core time on one job slot | `make formal` |
| Mutants (38 deliberate one-line faults, `dv/salu/mutants.tsv`, `doc/mutants.rst`) | 38 killed | `make mutants` |
| Gate-level run of the small stage's netlist from unknown state at zero delay (`salu_smoke_small`, `salu_registers_small`, `salu_random_full_small_2`, `salu_random_gaps_small_1`, `salu_bubbles_small`, `salu_reset_traffic_small_1`, and a check that every control output is known after reset, on the netlist and on the RTL) | all six tests pass, every control output known after reset on the netlist and on the RTL | `make gatesim` |
| Lint and synthesis lint of the large, small and formal builds | clean | `make lint`, `make elab` |

## LPM lookup

The LPM lookup is the second companion block. It finds the longest stored prefix that matches a key and returns that route's 16-bit next hop, at one lookup per clock and a fixed latency of 8 cycles. Routes are inserted, replaced, deleted and found by commands written through APB4, and the block carries them out in its own pipeline slots while lookups keep flowing, so every lookup sees the whole route set either before or after a command. Its top is `tcms_lpm_top`, its ports and registers are specified in `doc/lpm/interface.rst`, its design is described in `doc/lpm/design.rst`, and its review findings are in `doc/lpm/design_review.rst`. It is usable alone and shares only the generic wrappers (RAM, clock gate, pipeline register) with the other blocks.

The block is complete in RTL, tested at the top level, laid out unit by unit and run as a netlist, but it is not yet signed off: its coverage and formal proofs have not been done (see the known issues).

```
 lkp_* ─► input reg ─► hash (I) ─► direct levels 0-3 ─┐
          ready reg    node CRC     segments x S      ├─► match (P) ─► route table (R, T) ─► rsp_*
             ▲         per level    (H, N, C)  ───────┘   deepest       tag compare,
             │                                             level, L,     next hop
             │                                             route CRC
 APB4 ◄─► registers ─► engine (probe, write, clear, counts) ◄── probe results (P, T)
           │
           └─► irq_o
```

- Three builds: large (64-bit keys, 16 levels, 16 segments of 2,048 node entries, 16,384 route entries), small (32-bit keys, 8 levels, 4 segments, 4,096 route entries) and formal (12-bit keys, for proofs).
- Levels of four lengths with a 30-bit bitmap per node: levels 0 to 3 directly indexed, the deeper levels in two-bank hashed segments that each level owns by a range register, and a two-bank hashed route table. All levels are probed in parallel and the route table is read only when a level matched.
- `INSERT`, `DELETE`, `FIND`, `LOOKUP` and `CLEAR` commands carried out by probe and write ops in the pipeline, with two-bank placement (fewer valid entries, bank 0 on a tie), node allocation and freeing, replace of a stored route, and a full refusal that changes nothing.
- Hitless update: a command takes at most two lookup slots, after waiting up to `UPDATE_WAIT` cycles for a free one, and completes within 2 `UPDATE_WAIT` + 2L + 8 cycles. `CLEAR` sweeps every tile row in 128 cycles.
- Range writes checked against the rules of review finding L1, with an assertion that every stem's segment lies inside its level's range.
- Low power: only the addressed buckets' tiles are enabled, a level that holds no nodes is not read, and 110 clock gates with their own enables sit on the wide pipeline registers. After 16 idle cycles no RAM, register or clock gate is enabled.
- APB4 registers with commands, results, level ranges, node and route counts, counters of lookups, hits, misses, default answers, commands, full and not-found results, refused range writes and bubbles, an interrupt and a C header in `sw/tcms_lpm_regs.h`.

Each figure is printed by the test named, which fails when its requirement is missed. The tests run under `make test`.

| Figure | Requirement | Measured | Test |
|---|---|---|---|
| Lookups per cycle, 1,000,000 lookups of random keys against realistic routes, with 50 route commands | 1, ready low only for engine slots and clears | 0.999900 on both builds: ready low only in the 100 bubbles of the commands, 1.000000 over the other cycles | `lpm_target_throughput_large`, `lpm_target_throughput_small` |
| Latency of every lookup | one fixed L, at most 16 | 8 for every lookup of every test | every top-level test, printed by `lpm_target_latency_large` and `_small` |
| Hitless update, an `INSERT` or `DELETE` every 64 cycles under full load, 600 commands | every lookup equal to the model on one side of each command, two slots per changing command, one per other | every lookup equal, checked also in the exact order of entry, and exactly those slots lost (also in `BUBBLES`) | `lpm_target_hitless_large`, `lpm_target_hitless_small` |
| Command time under full load, `UPDATE_WAIT` of 0, 1, 16 and 255 | within 2W + 2L + 8 (24, 26, 56 and 534 cycles) | 21, 23, 53 and 531 cycles with a write, W + L + 3 without | `lpm_target_command_time_large`, `_small` |
| `CLEAR` under full load | within R + L + 8 (144 cycles) | 138 cycles, ready low in exactly 128, no bubble | `lpm_review_l2_large`, `_small` |
| Table sizes, filled | large 16,384 route entries and 16 segments of 2,048 node entries, small 4,096 and 4 of 2,048 | never more stored than these, every segment filled to 99% or more, every full refusal predicted by the model | `lpm_target_tables_routes_*`, `lpm_target_tables_segments_*` |
| Route table fill at the first full refusal, random routes of one length, the level owning all segments | at least 70% | 76.0% large, 82.7% small | `lpm_target_fill_routes_large`, `_small` |
| Node fill of one level at the first full refusal, the level owning 8 segments (large) or 2 (small) | at least 70% | 80.9% large, 79.5% small (81.7% with 4 segments, large) | `lpm_target_fill_nodes_large`, `_small`, `lpm_target_fill_nodes_4_large` |
| RAM reads on the random workload, counted at the RAM wrappers | only the reads of the read rule | equal to the rule (15,257,556 reads on the large run) | `lpm_target_reads_large`, `_small`, and every top-level test at its end |
| RAM, register and clock-gate enables after 16 idle cycles | none | none | `lpm_target_idle_large`, `_small` |

Synthesis of the large build by `make synth-lpm` (2.5 ns clock, ASAP7 slow corner, register-file tiles as macros, before layout):

| Figure | Value |
|---|---|
| Cells | 86,702 |
| Register-file tiles | 593 (384 in the segments, 192 in the route table, 17 in the direct levels) |
| Flip-flops | 6,382 |
| Clock gates | 110 |
| Area | 174,677 um², 163,186 of them in the tiles |
| Setup timing at 2.5 ns | met. Worst slack 273 ps, on the clear-row decode of the level-1 bitmaps, a net of 52 loads that synthesis leaves to layout to buffer. The synthesis estimate with wires, clock tree and port buffers gives a period of 1,036 ps, set by the path from the range registers through a segment's owner select and stem compare. Stage P (deepest level, mask and route CRC), estimated near 2.4 ns in the plan, is shorter than that period by the same estimate, so it was not split |

`make pnr` lays out the lookup's large build unit by unit after the stateful stage, because the whole block of about 87,000 cells with 593 tiles is past what one layout run takes. It uses the same configuration and constraints as the other blocks and the lookup's own file list. The direct levels, one segment (segment 0; the sixteen differ only in the index that selects their range) and the route table hold their tiles as macros, placed by the tile rule of the bank at 30% utilization. The top is laid out with its seven kinds of unit as black boxes, as the sketch's top is, so its layout holds the stage records of the pipeline and the merge of the segments' probes, and the sixteen segments are put back under the module names that synthesis gave them for the equivalence check. Every row is from the same run of plain `make pnr` as the sketch's, and every routed netlist is proved equal to its RTL. The clear-row decode net that synthesis left unbuffered lies in the direct levels, which meet setup with 1,543 ps.

| Unit | Cells (clock gates) | Area um² | Routed nets | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Power WC / BC mW | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|
| `tcms_lpm_hash` | 2,153 (1) | 255 | all 2,320 | 0 | 1,519 | 36 | 1,711 | 34 | 0.38 / 0.63 | proved |
| `tcms_lpm_direct` (17 tiles) | 5,191 (6) | 5,467 | all 6,297 | 0 | 1,543 | 53 | 1,674 | 16 | 40.0 / 40.7 | proved |
| `tcms_lpm_segment` (24 tiles) | 5,515 (5) | 7,391 | all 7,478 | 0 | 1,017 | 71 | 1,411 | 16 | 55.3 / 55.6 | proved |
| `tcms_lpm_match` | 2,233 (1) | 254 | all 2,458 | 0 | 1,226 | 37 | 1,561 | 35 | 0.28 / 0.47 | proved |
| `tcms_lpm_route` (192 tiles) | 26,480 (2) | 56,684 | all 37,767 | 0 | 403 | 75 | 1,041 | 37 | 443 / 446 | proved |
| `tcms_lpm_engine` | 6,548 (4) | 818 | all 6,920 | 0 | 1,129 | 24 | 1,277 | 28 | 0.32 / 0.51 | proved |
| `tcms_lpm_regs` | 4,510 (11) | 578 | all 5,122 | 0 | 966 | 26 | 1,200 | 42 | 0.12 / 0.19 | proved |
| `tcms_lpm_top` (without its units) | 3,147 (5) | 341 | all 4,177 | 0 | 1,215 | 24 | 1,334 | 31 | 0.28 / 0.45 | proved |

The route table's worst setup path at WC is its tile write mask, which meets with 403 ps (1,062 ps at BC), driven to 192 tiles on a die of 434 um. The direct levels' and the segment's masks meet with 1,720 and 1,243 ps at WC. Power uses the flow's default switching activity, of which the tiles take most.

`make gatesim` synthesizes the lookup's small build and runs seven of its top-level tests on the netlist from unknown state at zero delay: `lpm_smoke_small`, `lpm_registers_small`, `lpm_commands_small`, `lpm_random_full_small_2` (random commands under full-rate lookups), `lpm_random_test_en_small` (random traffic with `test_en_i` high), `lpm_reset_clear_small` and `lpm_reset_traffic_small`. Its reset check, on the netlist and on the RTL from unknown values, checks that every control output is known and every register reads its reset value after reset, that `lkp_ready_o` rises after the clear of 128 cycles, and that no tile is read or written and no clock gate is enabled at any of 266 edges with `rst_ni` low, among them a reset of 256 cycles that meets lookups and register writes. All seven tests and both reset checks pass.

## Continuous integration

`.ci/run` installs the packages on a clean clone and runs `make ci`. Its job slots follow the cores that `nproc` reports, so `taskset` limits them as well. The tests, coverage and mutants share the slots, and the proofs hold up to three of them (one on a machine of two or three cores, which then runs the 13 proof tasks one after another). Lint and the synthesis lint run beside them. Work that another check already does is not repeated:

- coverage runs the 28 tests of the sketch and the eight of the stateful stage that the coverage document (`doc/coverage.rst`) names with its reasons, and builds each testbench configuration once, at the Verilator optimization levels that were chosen from measured build and run times (`tools/tools.mk`);
- the tests marked `sim=verilator` on the large and small builds run in Verilator under coverage only, and `make test` prints each of them as left to coverage;
- the mutants start once the tests are done, take each named test's verdict on the unchanged design from that run, and run only the test named in their row;
- each simulator test runs on one simulation thread and one build thread, to match the one slot that it holds.

`make test` keeps every test at its full length, and a check that passes its time limit fails as before.

The core time of each check (user and system time of the check and all its processes) was measured with the check run alone on two or three job slots of the shared 8-core machine. It depends little on the number of slots or on the load. The first column is the check as version 1.0 ran it.

| Check | Core time before | Core time now | Measured by |
|---|---|---|---|
| lint | 29 s | 29 s | `/usr/bin/time make lint` |
| elab | 3 s | 3 s | `/usr/bin/time make elab` |
| test | 4,992 s, 191 simulator runs and 14 Verilator runs with their builds | 3,476 s, 191 simulator runs and the formal build's one Verilator run, added up from the runner's core time of each run (4,312 s for `make test` alone, with all 14) | `/usr/bin/time make test JOBS=3`, before with `SIM_THREADS=` |
| coverage | about 17,300 s, 177 tests in 24 builds (12,935 s measured on 169 of them, and the eight further stress seeds estimated from their first seeds) | 2,584 s, 28 tests in 14 builds | `/usr/bin/time make coverage JOBS=3`, and before the core times that two runs of `make coverage JOBS=3` printed for every test but the further stress seeds, added up |
| mutants | 778 s, with the named tests also run on the unchanged design and the simulator on one thread | 588 s, less the 190 s of those runs, whose verdicts `make ci` takes from the test run | `/usr/bin/time make mutants JOBS=2 MUTANT_BASELINE=FILE`, with FILE naming only `tcms_update_unit` (about 1 s), so the other seven named tests ran on the unchanged design |
| formal | 869 s | 869 s, unchanged | `/usr/bin/time make formal FORMAL_JOBS=3` |
| stateful stage's test and mutants | none | about 580 s: 448 to 454 s for its 85 test runs with the concurrent copies of its proofs bound (two of them Verilator runs with their builds, which `make ci` leaves to coverage) and 122 s for its 38 mutants with the runs of their named tests. Its lint and synthesis lint are in the rows above | the runners' core time of `make test TEST_LIST=dv/salu/tests.list JOBS=3` and of `make mutants MUTANT_TABLES=dv/salu/mutants.tsv JOBS=2` |
| stateful stage's coverage | none | 204 to 256 s for its eight tests with their builds, merge and annotation (236 s in a run of `make ci JOBS=4`) | the core time that `make coverage` prints for the stage |
| stateful stage's proofs | none | 516 s for its seven tasks | `make formal FORMAL_TASKS= FORMAL_JOBS=1`, which runs the stage's tasks alone |
| LPM lookup's test and mutants | none | about 780 s: 680 s for its 105 test runs (five of them Verilator runs with their builds, which `make test` runs itself because the lookup has no coverage run yet) and 104 s for its 30 mutants with the runs of their named tests. Its lint and synthesis lint are in the rows above | the runners' core time of each run, added up from the 6-core run of `.ci/run` below |
| Total | about 24,000 s (400 minutes) | about 9,700 s (162 minutes), with the stage's 1,330 s and the lookup's 780 s | |

Full runs of `.ci/run` on clean clones with an empty HOME measured the wall times below on this 8-core machine (the whole script under `/usr/bin/time`, package installation included). The first pair of runs with the LPM lookup started about two minutes apart on disjoint cores, and the 2-core run went on alone after the 6-core run ended. After that pair, the CRC functions of the lookup's hash and match units moved into its package and two of its mutant rows were redrawn, and a second 6-core run, alone on the machine, passed on that final code. After it only the README changed. The earlier columns are kept: the run of version 1.1 had neither the stage's sign-off checks nor the lookup, and the run at the stage's release had no lookup. The 2-core run took less time now than at the stage's release although it had more to do, so the wall time depends on the machine's state as much as on the checks. The runs of sketch version 1.2, on its final code, were a 6-core and a 2-core run started about two minutes apart on disjoint cores; after them only the README changed.

| Full `.ci/run` | Wall time of version 1.1 | Wall time at the stage's release | Wall time with the LPM lookup | Result with the LPM lookup | Wall time of sketch version 1.2 | Result of sketch version 1.2 |
|---|---|---|---|---|---|---|
| 6 cores (`taskset -c 2-7 bash .ci/run`) | 1,600 s (27 minutes) | 1,193 s (20 minutes) | 1,155 s (19 minutes), 1,151 s of `make ci`; on the final code 979 s (16 minutes), 975 s of `make ci` | 399 passed, 0 failed, both runs | 1,215 s (20 minutes), 1,211 s of `make ci` | 401 passed, 0 failed |
| 2 cores (`taskset -c 0,1 bash .ci/run`) | 4,529 s (75 minutes) | 3,134 s (52 minutes) | 2,966 s (49 minutes), 2,963 s of `make ci` | 399 passed, 0 failed | 2,871 s (48 minutes), 2,867 s of `make ci` | 401 passed, 0 failed |

On two cores in the run with the LPM lookup the tests ended at 1,983 s, the proofs took 1,234 s on their one job slot, and coverage ended last, at 2,962 s of `make ci`. In the 2-core run of sketch version 1.2 the tests took 2,415 s, the proofs 1,246 s and coverage 2,704 s. The lookup's million-lookup targets take under half a minute each in the simulator, so they run on both builds in `make test` and no longer target was needed.

## Known issues

These are the open points as of this version, each with its reason.

- The formal harnesses of the sketch and of the stage tie the test enable to 0, so the proofs say nothing about the test enable.
- The layouts of `make pnr` cover the sketch's and the LPM lookup's units one at a time, and no chip-level layout of either large build exists. The scoreboard, the bank controller, the sketch's core and top and the lookup's top are laid out with the units they contain cut out, so the wires between units are not seen, and every box pin is timed with the same 500 ps port delays as every other unit port. Of the lookup's sixteen segments only segment 0 is laid out; the others differ from it only in the constant index that selects their range. The router's own DRC is the only design-rule check; no KLayout DRC or LVS was run. Power figures use default switching activity, so the saving of the clock gates is not measured.
- The bank controller's layout of version 1.2 meets hold with 37 ps at WC and 17 ps at BC. Its clock tree grew by two levels for one added flip-flop on the 210 um die, and the hold repair still reaches its buffer limit at the clock-tree step on 180 um, so the next change to that unit can miss hold again.
- The rule that nothing is enabled while `rst_ni` is low is checked by the testbench's enable probes (`top_reset_hold`) and by the gate-level reset check. No assertion can check it, because every assertion is disabled in reset, and no proof covers it. `top_reset_hold` checks the length of the clear after the release only against the testbench's limit of 2,000 cycles, and not the cycle in which the clear starts.
- The bank's tile placement needed four layout runs. The rule it now follows (tile pin edges clear of the M4 grid lines and each tile pair on the M5 strap pitch) was worked out from those runs, not from the rule deck, and may need revisiting if the tile or the floorplan changes. The reporter's six tiles are placed by the same rule.
- The gate-level run (`make gatesim`) uses the small build at zero delay, so it checks no timing. Its netlist runs four top-level tests (`top_smoke_small`, `top_apb_regs_small`, `top_rep_report_backpressure_small` and `top_scan_enable_small`). The probes that count gate enables are not bound to the netlist, so there the scan test checks the results against the reference model but not that every gate saw the test enable. The netlist's reset check watches the tiles and the clock-gate cells while reset is held, but not the enables of ungated registers, and it holds the long reset from the idle state, not from unknown values. Synthesis removes the small build's intake skid gate together with its register (202 gates in the netlist against 203 in the RTL), so that gate is checked in the RTL only. No drain with an error response and no reset under traffic runs on the netlist, and the large build's netlist is not simulated.
- The proof that results equal the sequential model with free input reaches depth 12, against the aim of about 20. Step 12 did not finish in two attempts (34 minutes with 32-bit counters, 12 minutes with the formal build's 8-bit counters), so its window holds folds and a fold chain but no forwarded result. Forwarding from C, H1 and H2, the pair-word wait and a marker between read and write are proved only with two updates and one marker (`order_pairs`, depth 18, and depth 22 in `make formal-deep`). A victim forward from H2 and counter saturation fall inside no proof of `make ci`, and the deep cover run (`cover_deep`) stopped at step 17 with 14 of its 15 points reached. The large and small builds are covered by the same properties in simulation only.
- Every gated register keeps its own enable, and each gate's enable covers the enables of the registers that it clocks, which the formal model of the gate relies on. No automatic check enforces that rule; every group was checked by reading.
- The key FIFO holds exactly the 32 keys that the large build's pipeline can hold. The bound is derived in the design guide and checked by assertions in every test, not proved.
- Hash rows 2 and 3 (CRC-32K and CRC-32Q in the reflected form of the specification) are checked only against the project's own implementations, because no standard check values exist for those forms. Rows 0 and 1 are checked against zlib and the standard CRC-32C check value.
- The top-level testbench takes the first cycle with `s_axis_tready_o` low after a request as the marker's cycle, so the tests that check that cycle keep the queues from filling around it. While `CTRL.ENABLE` is 0 no port shows the marker, so the testbench places it at its drain's first address, and the stress test makes no swap request while such a marker is owed, because the model could not tell whether the block holds or merges it.
- A write that clears `REPORTS` or `FOLDS` in the cycle in which a report is queued or a fold is made is not checked, because that cycle is not visible at the ports. The 32-bit wrap of the RC counters is checked in the register unit test only, by forcing the counter near its limit.
- The scoreboard delays a read that would meet a bypass write of its pair word even when that write will not change the counter, because the change is not known at issue. This costs a one-cycle wait in rare cases (47 waits in 6,000 uniform updates in `core_random_uniform`).
- Verilator builds of the top-level testbench take about 2 minutes without optimization and about 7 minutes at the default level, so only `top_smoke` runs in Verilator under `make test`, and `make ci` leaves that run to coverage. `make coverage` builds and runs the rest of its tests in Verilator. Before each test got a process of its own, the whole dispatch became one C++ coroutine that did not compile within 30 minutes.
- The 2-core run of `.ci/run` took 48 minutes on sketch version 1.2 against the limit of 100 on this machine's cores, 49 minutes when the LPM lookup joined, 52 minutes for less work at the stage's release and 75 minutes for still less in an earlier run. A machine with slower or busier cores comes closer to the limit, and each check added to CI adds to that time. The LPM lookup's coverage and proofs, still to come, will add to it.
- Coverage runs 28 chosen tests, so a change to the RTL or the tests can leave a point that only a left-out test reaches, which then fails `make coverage` until that test is added to its list. `RequestsTogether_C` is reached by one test only (`top_swap_sources`).
- The stage's order proof reaches depth 19 with free input, against the aim of 22, which a dependence at distance 4 needs, and of 20 for a write-combined run of three requests. Two attempts at depth 22 did not finish (free input with bitwuzla, yices and ABC's `bmc3`, where step 19 took over 4 minutes; and runs restricted to two or three requests, one action and narrow indices, which did not finish steps 18 to 20). Its window therefore holds dependences at distance 1 only, and dependences at distances 2 to 4, write combining and the history register are checked in simulation only, by the directed tests of review finding S2 and by the same model check bound to every test. The stage's deep tasks of `make formal-deep` have not been run to completion.
- The stage's proofs restrict their stimulus: operands, constants and write data come from 3 bits, base, CPU address and fill count from 0 to 15, `CPU_WAIT` from 0 to 3 (so its reset value of 16 is not proved), and reset comes only in step 0. The sequential model uses the stage's own ALU and result modules, which only the datapath testbench checks against the independent reference model. The array is compared through CPU reads only, and the counters and interrupts are not compared. The proofs read internal signal names, so renaming them breaks the proofs. The large and small builds are covered by the same properties in simulation only.
- The stage's formal build is checked by lint, the synthesis lint, the proofs and the datapath test `salu_alu_formal`; no top-level test runs on it.
- The stage's counters are taken across their 32-bit wrap by a preset of the counter register through the testbench, not by counting. Its tests start from a random two-state register state, and only the six tests of the gate-level run start from unknown values. The netlist run has no probes, so it checks neither the RAM enables nor the enables in reset, and it runs at zero delay.
- Coverage of the stage runs eight chosen tests, seven on its small build's top-level testbench and one on its datapath testbench, so a point that only a left-out test or only the large build reaches would fail `make coverage` until a test that reaches it is added to its list.
- The stage's tile rule was extended from router results (violations with an M4 grid line 3, 9 or 21 nm inside a pin edge, none at 15, 27 or 33 nm), not from the rule deck. Its die of 370 um is set by the tile array, and its power figures use default switching activity.
- One power point of the stage is known and left as it is: the R, M and X records load the whole op for an error, of which only the kind is used. It changes no result and not the idle figure.
- The formal build's issue queue has four entries, which limits its intake to about 0.78 updates per cycle. That build exists for proofs and core tests only.
- The LPM lookup is not signed off. Its coverage and formal proofs have not been done, so `make coverage` and `make formal` leave it out. Its formal build is checked by lint, the synthesis lint, the hash and model checks, the engine's unit tests and two random top-level tests only, and its assertions have not been proved.
- The LPM lookup's gate-level run uses the small build at zero delay, so it checks no timing. The netlist has no wrappers to probe, so its tests check neither the RAM read count against the read rule nor the enables in reset, and its reset check watches the tiles and the clock-gate cells but not the enables of ungated registers. The large build's netlist is not simulated.
- The LPM synthesis figures are from one run of `make synth-lpm` before layout, and the period of 1,036 ps is the synthesis estimate of the whole block. The layouts time each unit alone at 2.5 ns with its ports at the 500 ps delays, so the shortest period of the whole block is not measured.
- The 32-bit wrap of the LPM counters is not tested in `make test`. It was checked only in a scratch testbench of the register unit, by forcing the counters near the limit.
- The LPM reference model predicts full refusals with the same placement rule as the specification. Its self-check compares that prediction with an independent bucket count only on the formal build's small geometry. On the large and small builds the prediction is checked against the design's results.
- Review finding L1 is tested on the large and small builds. On the formal build, whose two segments are too few for the case of the finding, only the refusal part runs in the random tests.
- Two LPM mutants are waived with their reasons in `dv/lpm/mutants.tsv`: one moves the default route's clear from row 0 to the later rows of the sweep, which no port can see, and one sits in a generate branch that no build elaborates.
- The LPM testbenches reuse the stateful stage's enable probe as it is, and the top-level testbench's APB master and verdict code repeat the stage's. The engine's bucket fill and free-way functions for route and node buckets differ only in width.
- A write to `RANGE_j` with FIRST equal to the number of segments and COUNT 0 is taken, as the specification's rule reads, although it names no segment.
