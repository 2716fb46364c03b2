# Titania-CMS

Titania-CMS is a flow-telemetry sketch for the egress side of a data-center switch port. It counts packets or bytes per 128-bit flow key in a count-min sketch with conservative update, reports heavy hitters once per epoch, and swaps between two copies of its counters without stopping the traffic, so the finished epoch can be written to memory and cleared while the next one counts. It is written in SystemVerilog for one 400 MHz clock and targets ASAP7.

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
- Double-buffered counters with a hitless swap from a timer, a register command or an external tick, held and merged swaps, and a drain over a 128-bit AXI4 master in 16-beat bursts that clears the copy and skips regions that no update touched.
- Heavy-hitter reports over AXI4-Stream with a 64-entry per-epoch filter that replaces its oldest entry when full, so no first report is lost.
- APB4 registers with a staged epoch configuration (`CMD.APPLY`), interrupt and counters, and a C header in `sw/tcms_regs.h`.

The behaviour at the ports and registers is specified in `doc/interface.rst`. The design is described in `doc/design.rst`.

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | Every test of `dv/tests.list` in the simulator, in parallel |
| `make elab` | Synthesis lint of each build: no latch, loop, undriven or multiply driven net |
| `make mutants` | The mutant table of deliberate test bugs, for the units whose tests pass |
| `make coverage` | Line, branch and cover-point coverage of the same tests in Verilator |
| `make ci` | lint, test, elab, coverage and mutants, closing with one `N passed, N failed` line |
| `make synth` | Synthesis of the full large build for ASAP7 at 2.5 ns, slow corner |
| `make formal` | SymbiYosys proofs of the core at the formal build's size, outside `make ci` |
| `make model` | The Murphi models of the pipeline and the epoch handshake (runs for about 15 minutes) |

The test command is `make ci`, which `.ci/run` runs on a clean clone after installing its packages. Which tool runs each step, and their versions, is in `tools/README.rst`.

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with the file lists `tcms_large.f`, `tcms_small.f` and `tcms_formal.f` |
| `rtl/model/` | Simulation model of the register-file tile |
| `dv/` | Testbenches (`top`, `core`, `unit`, `common`), the reference model (`model`), mutants and test inputs (`tests/cases`) |
| `doc/` | Interface specification, design guide, design review, model checking, mutants |
| `syn/` | Timing constraints |
| `model/` | Murphi models |
| `sw/` | Register header |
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
| Enables after 32 idle cycles, also after a timer swap while idle | none | none | `top_idle` |
| Large drain, cycles at 200 ns response latency | at most 20,000 | 16,467 | `top_drain_cycles` |
| Input stall per swap, cycles | at most 2 | 1 | `top_swap_stall` |

Synthesis of the large build by `make synth` (2.5 ns clock, ASAP7 slow corner, register-file tiles as macros, before layout):

| Figure | Value |
|---|---|
| Cells | 308,214, of which 512 register-file tiles |
| Flip-flops | 48,609 |
| Area | 183,813 um² |
| Setup timing at 2.5 ns | met, no negative slack; the synthesis estimate of the layout puts the period at 1,086 ps |

Worst setup slack at each unit's registers, from the same netlist timed as written (no layout buffering), in ps:

| Unit | Slack | Unit | Slack |
|---|---|---|---|
| Intake | 1,102 | Update engine | 1,262 |
| Hash | 1,560 | Epoch manager | 1,398 |
| Scoreboard | 1,172 | Drain | 1,259 |
| Bank controller | see below | Reporter | 1,223 |
| Registers | 1,171 | | |

In the bank controller the netlist as written drives each half's tile write mask (128 tile pins) from one gate, and timing that net unbuffered gives -2,947 ps. Layout buffers such nets, and the synthesis estimate above includes that buffering, but no layout has been run, so this is not yet shown.

## Verification

One transaction-level reference model (`dv/model`), written from the specification, predicts counters, estimates, reports, drained images and register counters. The IEEE row of the hash is checked against zlib's `crc32` through DPI-C. The block-level testbench (`dv/top`) drives both lanes with random gaps, an APB master, an AXI4 memory with random latency, backpressure and injected SLVERR, and a report sink with backpressure, and checks every drained image, report and estimate bit for bit, the count-min bounds and the error bound e^-d. The update core has its own testbench (`dv/core`), and the hash, drain, reporter, update engine and the shared FIFO, skid buffer and RAM wrapper have unit tests. Tests start from a random register state with assertions on.

| Check | Result | Command |
|---|---|---|
| Tests in `dv/tests.list` | 80 listed, all required, all passing | `make test` |
| Line coverage of the RTL (Verilator blocks) | 100% (359 of 359) | `make coverage` |
| Branch coverage of the RTL | 99.7% (309 of 310), 15 waived points with reasons in `dv/coverage_waivers.txt` | `make coverage` |
| Test-plan cover points (`doc/test_plan.rst`) | all hit | `make coverage` |
| Mutants (30 deliberate one-line faults, `doc/mutants.rst`) | 29 killed, 1 proved equivalent, none survived | `make mutants` |
| Murphi models of the pipeline and the epoch handshake (`doc/model_check.rst`) | all four pass | `make model` |

## Known issues

These are the open points as of this version, each with its reason.

- Layout, equivalence and gate-level checks (`make pnr`) are not written and have not been run. Timing is therefore shown only by synthesis before layout, and the hold and fast-corner checks of a release are missing.
- The SymbiYosys proofs of the core (`make formal`, `doc/formal.rst`) all pass but fall short of the depth aimed at: the proof that results equal the sequential model reaches depth 13 with free input, and the deeper proofs (depth 18, progress 30) allow only two updates and one marker. They run outside `make ci` because they take about 20 minutes, and their SVA versions are not yet bound into the core testbench.
- The clock gates of the wide register groups (design guide, section "Clock gating") are timed only by synthesis before layout. No clock tree has been built, so the insertion delay of the gated clocks and the hold check at each gate are not yet shown. Each gated register keeps its enable multiplexer as well, so gating saves clock power but no area.
- Hash rows 2 and 3 (CRC-32K and CRC-32Q in the reflected form of the specification) are checked only against the project's own implementations, because no standard check values exist for those forms. Rows 0 and 1 are checked against zlib and the standard CRC-32C check value.
- The registers and the epoch manager have no unit tests of their own. They are tested through the top-level tests only, among them the directed tests `top_cfg_split_apply`, `top_timer_period`, `top_swap_held` and `top_irq_rules`.
- The timer is not run at the upper limit of `PERIOD` (20,000,000 cycles). `top_timer_period` only checks that no timer swap comes within 250,000 cycles at that setting.
- The scoreboard delays a read that would meet a bypass write of its pair word even when that write will not change the counter, because the change is not known at issue. This costs a one-cycle wait in rare cases (47 waits in 6,000 uniform updates in `core_random_uniform`).
- The drain always sends a burst's data after its address. The other order, which the interface also allows, is therefore never exercised, and the test plan has no cover point for it.
- Verilator runs of the top-level testbench take 5 to 9 minutes to build, so only `top_smoke` runs in Verilator under `make test`. `make coverage` builds and runs the rest in Verilator.
- The formal build's issue queue has four entries, which limits its intake to about 0.78 updates per cycle. That build exists for proofs and core tests only.
