# Chojnice-BPU

Chojnice-BPU is the decoupled branch prediction unit of a two-thread SMT RV64GC core, written in
SystemVerilog for ASAP7 at about 400 MHz. Every cycle it picks one thread, predicts one fetch block
of up to 32 bytes for it and writes the block into a 64-entry fetch target queue, from which the
blocks go to the instruction cache. The queue keeps each block until the core retires it, so that a
redirect can restore the block's history and return stack and retire can train the tables with
what the prediction saw. A dependence-based pre-computation engine runs the load chains that end
in indirect calls ahead of the calls and supplies their targets. The redirect, retire and snoop
ports are registered, so each such input acts in the cycle after the core presents it.

```
              APB ──► chj_apb_regs ◄── events
                           │ ctrl, flush, status
                           ▼
 start, redirect ──► chj_iso_ctrl (modes, ASID map, walkers, cycle owner) ──► walk, hold, flop clear
                           │
            ┌──────────────┴───────────────┐
            ▼                              ▼
       chj_smt_arb ── prediction slot ──► chj_pred_pipe  s0 ─► s1 ─► s2 ──► chj_ftq ──► fetch request
            ▲  cache, write, walk slots     │    │      │       │ override    │   ▲
            │                        chj_l0_btb chj_hist │  chj_btb, chj_tage │   │ redirects,
            │                        (s0 loop)           │  chj_ittage (SRAM) │   │ retire x2
            │                                          chj_ras    chj_corr ◄─┐│   │ snoops x2
            │                                                       ▲        ││   ▼
            │                      snoops ──► chj_dep_pred ──► chj_pce ──────┘│ pre-computation port
            └──────── write slot ─────────── chj_train ◄── metadata ──────────┘
```

## Features

The RTL is release 1.0 (commit `97955b0`) with later fixes to tenant isolation, and the table
below describes it as it stands. Its ID register reads 0x43484A10, which is design code "CHJ" and
release 1.0 in fields that `doc/interface.rst` and `sw/chj_bpu_regs.h` name. Every feature of
the table is built, and the top-level and program tests compare the block with the C++ reference
model at the ports, cycle by cycle.

| feature | state |
|---|---|
| Prediction pipeline s0 to s2, 64-entry zero-bubble L0 BTB, 2-bubble override | built, tested at the top level |
| 4,096-entry 4-way main BTB in RAM wrappers, hit sorting, straddling branches | built, own testbench and top level |
| TAGE: context-tagged bimodal base and six tagged tables on 8 to 256 history bits, use-alternate per context | built, tested at the top level |
| Global and path histories with folded registers, checkpoint and exact repair on every redirect, cleared at every context change (an ASID that misses the thread's map is one, a replay never is) and at a mispredict at a block predicted before such a clear | built, own testbench, top level and proof |
| ITTAGE: four tables on path histories of 4 to 32 taken branches, trained on its own prediction | built, tested at the top level |
| Return stacks: 32-entry committed stack and 32-entry speculative queue per thread, bottom-of-stack repair, context tags | built, own testbench, top level and proof |
| Dependence predictor with its link table in 1R1W arrays and filtered 8-entry learning queues, pre-computation engine (8 chains, two address generators, stride lookahead) and correspondence unit (POT, PBT, wait rule, FSN wraparound scrub) | built, correspondence testbench, top level and FSN proof (by induction at a reduced size) |
| 64-entry FTQ: squash, replay, start, two retires a cycle, issue with backpressure, snoop checks | built, own testbench, top level and proofs (by induction at a reduced size) |
| Retire training with write filtering and two-cycle write slots for TAGE and ITTAGE allocation | built, tested at the top level |
| SMT arbiter with stall-aware round-robin on registered stall hints and the 15-of-32 credit guarantee | built, top level and credit-floor proof (by induction at a reduced size) |
| Single-thread, shared and partitioned modes, with every index bit that partitioned mode gives up kept in the tag, mode changes under traffic, flush commands, selective walks, and context-ID reuse walked at any time, also under quiesce. A thread's walk epoch steps once per selective walk, however often reuses restart it | built, tested at the top level |
| APB registers behind one wait state, ID register with the release number, 40 event counters per thread (indirect mispredictions split by cause), C header `sw/chj_bpu_regs.h` | built, tested at the top level through the C header, which the harness takes every register offset and field from |

The specification is in `doc/`: `interface.rst` (ports, contracts, registers), `architecture.rst`
(units, tables, cycle rules), `verification.rst` (test plan) and `design_review.rst`.

## Using it

```
dv/scripts/setup_tools.sh        # RISC-V compiler, device-tree compiler and Spike, once
make lint test elab formal mutants MUTANT_FLAGS=--no-baseline   # the test command that CI runs
make formal-long                 # the proofs that take longer than CI allows
make perf                        # measured targets
make isolation                   # partitioned-mode bit-identity of thread 0's stream
make mutants-all                 # every mutant row
make coverage                    # line, branch, toggle and functional coverage (outside CI)
make synth                       # OpenROAD flow synthesis of the whole design on ASAP7 (outside CI)
make synth-units                 # each unit synthesized and timed alone (outside CI)
make sta-top                     # the whole block timed from the unit netlists (outside CI)
make pnr UNIT=chj_tage           # layout of one unit, then make pnr-report (outside CI)
make gls GLS_UNIT=chj_hist       # gate-level replay of one unit in Icarus (outside CI)
```

`.ci/run` installs the tools with `dv/scripts/setup_tools.sh` into `$CHJ_TOOLS` (default
`/tmp/chj-tools`) and runs the test command above. Each Verilator build runs `VERILATOR_JOBS` jobs,
the number of cores unless you set it (`make test VERILATOR_JOBS=2` on a shared machine).

`make lint` runs Verilator `-Wall` and slang on the simulation build and on the synthesis build,
with the waivers and their reasons in `rtl/lint_waivers.vlt`. `make elab` reads the design into
Yosys with `read_slang` and fails on a latch, a combinational loop, an undriven or a multiply
driven net. `make test` runs the RAM and primitive unit tests, the trace library tests, the
reference model's self-tests, the FTQ, BTB, history, return-stack and correspondence testbenches (each
with its own scoreboard), the random and directed top-level tests against the C++ reference model
(`dv/tests/top_tests.txt`), and the RISC-V program tests (`dv/tests/program_tests.txt`), in which
the harness replays Spike commit logs of the programs in `dv/tests/cases/` as the retire and load
streams. Every top-level test compares each fetch request and each pre-computation request with
their transfer cycles, and every APB read, with the C++ reference model in `dv/model/`, which was
written from the specification without reading the RTL. Assertions are on in every simulation.

`make formal` runs the SymbiYosys proofs that finish within a few minutes: the priority encoder, the
exact repair of the histories and the return stacks on every redirect, and, at reduced sizes, the
arbiter's credit floor, the FTQ pointers, the FTQ payload of a tracked block from its write to its
fetch request and retire record, and the correspondence unit's FSN rule (a used pre-computation
carries the FSN of the newest fetched instance of its O load in its own context, or of the one
before it for lookahead), each by induction. `make formal-long` runs the rest: bounded runs of the
arbiter, the FTQ pointers and payload and the correspondence unit at their shipped sizes. The same
properties run as concurrent SVA in every harness test. `make coverage` builds every testbench with
Verilator coverage and reports line and branch figures per RTL file beside the harness's functional
bins. It leaves out assertion code and the points that the verification document lists as
unreachable, each with its reason, and fails on any other point or bin that no run reached.

`make mutants` applies the deliberate test bugs of `dv/mutants/mutants.tsv` to copies of the
repository and checks that the test named in each row fails on it. CI runs every row of the units
whose own tests pass, each against the shortest test that kills it. Each top-level row verilates
its own mutated copy and compiles, without C++ optimization, only the generated files that its
fault changed (`dv/mutants/verilate_reuse.sh`). Every other object comes from the harness that
`make test-top` left.

Spike is not a Debian package. `dv/scripts/setup_tools.sh` installs the `spike` package from PyPI
("Python bindings of Spike"), which carries a Spike executable, and uses that executable. The
package needs Python 3.10 to 3.12 and Debian's `device-tree-compiler`.

## Measured results

| target | figure | measured by |
|---|---|---|
| at least 0.9 fetch blocks per cycle on a taken-branch loop kernel | 1.000 blocks per cycle | `make perf` (`perf_loop_kernel`) |
| at least 45% of fetch slots for each ready thread | 51.1% (`loop_kernel`) and 48.9% (`hostile_alias`) with one thread training heavily, own write slots counted as the thread's | `make perf` (`perf_share_loop_hostile`) |
| pre-computation cuts indirect mispredictions by at least a third, `pce_en` 1 against 0 in the same build | 41.4% over the four dispatch programs with randomly ordered types together (4,336 to 2,540): `vcall_array_random` 202 to 126 (37.6%), `vcall_list_random` 220 to 137 (37.7%), `vcall_array_shuffled` 1,960 to 1,184 (39.6%), `vcall_list_shuffled` 1,954 to 1,093 (44.1%) | `make perf` (`dv/scripts/run_pce_perf.sh`), loads snooped in fetch order, each at the earliest 3 to 12 cycles (drawn per load) after the fetch transfer of its block, and pre-computation loads answered at the earliest 4 cycles after their transfer |
| return mispredictions with pre-computation on within 10 of those with it off, in every dispatch program | equal in eight of nine, one more in `vcall_list_shuffled` (15 off, 16 on) | `make perf` (`dv/scripts/run_pce_perf.sh`) |
| partitioned mode: thread 0's stream bit-identical with thread 1 idle or hostile | 189,234 requests of thread 0 (fetch and pre-computation, with their transfer cycles) bit-identical in 8 runs against 2 references with thread 1 idle; thread 1 ran `hostile_alias`, dispatch programs, `jump_table` and `loop_kernel`, with flushes, context-ID reuse and chains | `make isolation` (also part of `make perf`) |
| TAGE against the bimodal base alone (no target in the requirements) | `nested_loops` 372 of 1,706 conditional branches against 431 with the bimodal base alone; `jump_table` 3 of 3,003 against 3 | `make perf` (`perf_mispredicts_*`), the bimodal figures once on an earlier build without the tagged tables |
| every unit and the assembled top routed with no DRC violation and no negative setup or hold slack at WC and BC | not met. Four units are routed, each with 0 DRC and 0 antenna violations, and the top is not assembled. `chj_hist` has no negative slack in any check (worst setup +42.4 ps at WC, worst hold +25.0 ps at BC, far-end hold +15.0 ps at BC), and neither has `chj_ittage` (worst setup +535.7 ps at WC, worst hold +25.1 ps at BC). `chj_btb` and `chj_tage` have none in the checks that the flow repairs. With each far-side register at the other end of the clock tree, hold is -34.4 ps at BC on `chj_btb`'s `o_resp` and -110.7 ps at WC and -197.6 ps at BC on `chj_tage`'s ports, and with the port clock pins picked again on the routed tree, `chj_btb`'s WC setup is -1.0 ps on one `o_resp` endpoint. `chj_ftq` has no routed layout. Its latest layout (30% utilization, on the FTQ RTL of release 1.0) passed global routing with -745.3 ps of WC setup on 151 endpoints and did not finish detailed routing | `make pnr UNIT=<unit>`, then `make pnr-report`. `chj_hist` on commit `c5038d2`, whose `chj_hist.sv` and package are those of the current RTL. `chj_btb`, `chj_tage` and `chj_ittage` on commit `ecdd5cc` (RTL of `5ddf3bc`, whose files of these units are those of the current RTL), with the far-end hold from the final timing of `f22daac` on the same routed designs. `chj_ftq` on commit `cf3de68`. `doc/verification.rst` gives the figures of every layout |
| about 400 MHz on ASAP7, which the specification states as a 250 ps margin at 2.5 ns WC before placement | met before placement. Timed whole from its unit netlists (587,541 cells), the block keeps 310.0 ps on its worst path, from the mode register of `chj_iso_ctrl` through the FTQ's predecode redirect output and the engine's completion into the correspondence s2 register, and no endpoint lies below 250 ps. Every unit of `rtl/core` with registers (30 of 32), timed alone with the 40% port budgets, keeps at least 250 ps on its registered paths, the least 291.6 ps in `chj_ras`. Their input-output paths, down to -563.2 ps (`chj_train`, `i_rec` to `o_events`), are parts of paths between units, which the top-level timing judges | `make synth-units`, then `make sta-top`, in one checkout of commit `d8f4118` |

The `make perf` figures of this section come from one `make perf` run on commit `d8f4118`, which
also ran `make isolation`, and a run on release commit `97955b0` gave the same figures.

`make perf` also prints, for every program, the conditional, indirect and return mispredictions
from the APB counters (`perf_mispredicts_*`), the indirect mispredictions split by cause and the
learning requests filtered and dropped. With pre-computation on, the remaining indirect misses of
the four random-order programs are mostly FSN mismatches (88 to 901 a program, results that come
after their call was predicted) and wait-limit misses (29 to 273). The run fails when a dispatch program drops
more than 1% of its learning requests. The most that any of the nine dropped is 19 of 16,894
(`vcall_list_sorted` with pre-computation on, 0.1%), and the other eight dropped none.
`vcall_list_long` is not one of the four. Its pre-computation runs in `make perf` have 300 indirect
misses with pre-computation on against 431 with it off.

### Runs on the current RTL

The current RTL is that of commit `5f75ff6`, which `d8f4118` merged, apart from one comment and one
assertion of `chj_ftq` that commit `3030bcd` changed. These runs were made on it:

| run | commit | result |
|---|---|---|
| `.ci/run` on a clean clone with an empty HOME, tools already installed | `f088ef4`, whose RTL and tests are those of the current RTL | passed in 15 min 42 s. Lint, elaboration, every unit testbench, 103 top-level and 42 program tests against the model, 24 proofs in 79 s and 30 of 30 mutant rows killed |
| `make synth-units`, then `make sta-top` | `d8f4118` | every unit with registers keeps at least 250 ps on its registered paths, and the whole block at least 310.0 ps (target table above) |
| `make perf`, which runs `make isolation` too | `d8f4118` | the four performance targets met, and thread 0's stream bit-identical in all 8 partitioned runs |
| `make coverage` over every unit testbench and the 93 top-level and 42 program tests of that commit | `234cf67` | passed in 33 min 58 s. Every RTL file at 100% of its line and branch points after the listed unreachable points. 344 of 348 functional bins were hit, and the other 4 cannot be hit |
| `make gls` of `chj_ftq`, `chj_hist` and `chj_iso_ctrl`, the three units whose logic changed after release 1.0 | `d8f4118` for `chj_ftq`, and `3746704`, whose `chj_hist.sv` and `chj_iso_ctrl.sv` are those of the current RTL, for the others | 31 replays, all passing: 7 of `chj_ftq`, 11 of `chj_hist` and 13 of `chj_iso_ctrl`, with the history clear compared in every cycle |
| `make formal-long`, the FTQ payload proof alone (`ftq.sby:bmc`) | `d8f4118` | bounded at depth 7 with no counterexample (2,156 s) |
| `make pnr UNIT=chj_hist`, then `make pnr-report` | `c5038d2`, whose `chj_hist.sv` and package are those of the current RTL | the routed history unit meets the layout target in every check |

### Runs on release 1.0 only

These runs were made on release commit `97955b0`. Of the units that they cover, only `chj_ftq`,
`chj_hist`, `chj_iso_ctrl` and the assertions of `chj_train_write` have changed since, and the
package has gained the history clear bit of the repair:

| run | result |
|---|---|
| `make gls` | 75 gate-level replays of recorded top-level and program traffic on the synthesized netlists of all 15 units of the block and three of their parts, all passing |
| `make formal-long` | the arbiter bounded at depth 30 (338 s), the FTQ pointers at 24 (214 s) and the correspondence unit at 4 (290 s), with no counterexample |

### Not run on the current RTL

- `make gls` of the 12 other units of the top, whose logic has not changed since release 1.0, and of the routed `chj_hist`
- `make formal-long` of the arbiter, the FTQ pointers and the correspondence unit
- `make mutants-all` (the 30 rows that `make mutants` ran in CI are every row of the table)
- `make synth` of the whole design, which has not been run on the release RTL either
- `make pnr` of any unit but `chj_hist`, `chj_ftq` among them

## Known issues

A design limit is something that the RTL or its testbenches do not do, or a target that the RTL
misses. A row marked not run names a figure that was not measured on the current RTL, or a
check that was not made.

| kind | issue | reason |
|---|---|---|
| Design limit | The FTQ's other per-entry fields (64 x 18 flop bits: start and end slots, redirected and push flags, context, stale bit, history clear mark) stay in flops beside the truncated-end arrays | the range checks read the slots, and the snoop checks the context, in the cycle in which the FSN arrives, and a history clear sets every clear mark of its thread in one cycle, so an array would move them one cycle later. The two retire lanes and the presented block also read the end slot and flags in one cycle (architecture, FTQ storage) |
| Design limit | After an execute mispredict has moved a thread from context X to Y, a predecode mispredict at an older block of X squashes Y's path but leaves the thread in context Y, so X's code is predicted and trained in Y's entries until the core presents the execute redirect that returns the thread to X (design review case 43). The histories are cleared at that predecode redirect | a predecode redirect never changes the context, and the interface requires an execute redirect whenever the privilege or ASID changes |
| Design limit | The POT, the PBT keys, the L0, the return stacks, the stride table, the histories and the event counters stay in flops | each is searched, cleared in one cycle, or read or written more than once a cycle (architecture, Storage) |
| Design limit | Of the units with RAM macros, `chj_ittage` meets the layout target, `chj_btb` and `chj_tage` meet it only in the checks that the flow repairs, and `chj_ftq` has no routed layout (Measured results). No layout of `chj_ftq` has been run on the current RTL, whose FTQ holds the history clear marks. The top is not assembled | the port delays of a unit laid out alone are referenced to the clock pins of its own first and last register (`syn/port_clock.tcl`), picked once after clock-tree synthesis. OpenSTA keeps one reference pin per port, so the repairs see hold only against the setup-side register, and the far-end check of the final timing is not repaired. The BTB's response leaves its macros through the bank select, tag compares and sort with 17.3 ps to spare. The FTQ's worst path runs from `i_mode` through the unit to `o_fetch_req`, which the budget of a unit alone leaves 500 ps less the skew between its reference pins, and which `make sta-top` times whole from the mode register of `chj_iso_ctrl`. One layout is run at a time here, for 20 minutes (`chj_ittage`) to four hours, and `chj_btb`'s detailed routing took 16.2 GB |
| Design limit | A thread held by the two-cycle hold rule is not covered by the 15-of-32 guarantee in a window that contains a held cycle: `hold_mutual` prints 14 as the lowest charge of a window in which a thread had a request in every cycle | a held thread wants nothing, by the rule; the shares that `make perf` measures stay above the 45% target |
| Design limit | `launch_dropped` is large under the dispatch programs (3,031 to 21,387 a run with pre-computation on, `make perf` on commit `97955b0`) | two launches a lane and eight chains; the launch width and the chain count were not changed |
| Design limit | A learning request is also filtered when its link has lost confidence since the producer's launch read, so that learning waits until the producer is snooped again | the filter reads a snapshot taken at the producer's launch read (96 bits a producer-window entry). Reading the table instead would need four more read copies of the link arrays and move the filter and its counts one cycle later, so the snapshot stays |
| Design limit | The PBT keeps only the latest completion per jalr, so a function-pointer load in the jalr's own block can replace a result that would have been used | a second result slot per source was not specified |
| Design limit | Bimodal and BTB updates are built from the row read at prediction | when two blocks in flight share a row, the later write wins; only BTB allocations are kept apart, by the ways that the allocation filters name |
| Design limit | A start redirect discards the training of a partly retired head block | the block never sends its block-end record |
| Design limit | The dependence units keep flop-clear checks of their own beside the shared `chj_clear_check` | the table applies clears one cycle late and the window checks only clears under a walk hold, which the shared checker does not take |
| Design limit | The unit testbenches take no waveform option | a waveform needs dump calls at every clock edge in each testbench |
| Not run | `make synth` of the whole design has not been run on the current or the release RTL. Its last complete run, on the RTL of commit `766371c`, before the port registers, FTQ arrays, learning stage and slot-path changes of release 1.0, took 1 h 47 min on a machine shared with other runs (42 min of CPU time, 29 of them in ABC) and gave 578,734 cells, 54,277 flip-flops, 133 macros and 122,011 µm² (per unit in `doc/verification.rst`). On the current RTL the 15 units of the top, each synthesized alone, have 585,914 cells, 52,228 flop bits and 135 macros in 122,600.7 µm² without the top glue (`make synth-units` on commit `d8f4118`) | the hierarchical run maps the kept units one after another in one process, and the machine ran at a load of 13 to 40 throughout, so the wall time is about 2.5 times the CPU time. `make synth-units` maps the units side by side, and `make sta-top` times the block from their netlists |
| Not run | Most units are not laid out, and the top is not assembled from routed units. `make synth-units` on commit `d8f4118` gives these standard-cell counts for the units that have not been laid out: `chj_corr` 140,955 (2 macros), `chj_dep_pred` 107,931 (6 macros), `chj_pce` 62,742, `chj_train` 59,274, `chj_ras` 49,879, `chj_l0_btb` 40,763, `chj_apb_regs` 23,361, `chj_pred_pipe` 11,136, `chj_iso_ctrl` 4,789 and `chj_smt_arb` 703, and 585,914 for all 15 units together | a layout of about 60,000 ASAP7 cells takes about 18 GB in this flow, and the machines here have 24 GB, so the four largest units and the whole block cannot be laid out here, and without them the top cannot be assembled from unit blocks. Layout is run on the units with many RAM macros (`chj_btb` 5,445 cells, `chj_ittage` 1,710, `chj_tage` 12,299 and `chj_ftq` 29,253 on the current RTL), where it shows whether the macro paths close at 2.5 ns, and on `chj_hist`, whose repair path takes its checkpoint from an input. The smaller units would fit in memory, but layout was kept to those units, and the block's timing is taken from `make sta-top` |
| Not run | Seven RTL files (`rtl/chj_bpu_pkg.sv`, `chj_apb_regs`, `chj_dep_window`, `chj_ftq_ptrs`, `chj_pce_pkg`, `chj_train` and `chj_train_write` in `rtl/core`) differ from the output of `verible-verilog-format` in the line breaks of some long expressions | no make target runs the formatter, and the formatter breaks these expressions less readably |
| Not run | The routed `chj_hist` of commit `c5038d2` has not been replayed, and the rule that keeps a replay redirect out of the ASID map and the context is never triggered in the gate-level replays of `chj_iso_ctrl`, because every replay in their traces carries its thread's own privilege and ASID. The rule is checked in RTL simulation (`hist_mark_replay_*` and the assertions of design review case 41) | the layout's build folder was not kept, and a replay takes its stimulus from the existing top-level tests |
| Not run | `make gls GLS_UNIT=chj_ftq_entries` fails on every trace tried (six, commit `d8f4118`): `o_pres_trunc` and `o_snoop_ctx` hold unknown bits in cycles in which the FTQ does not read them. No known bit differs, and the replays of `chj_ftq`, which contains the unit, pass | the don't-care table of `doc/interface.rst` qualifies ports of the 15 units of the top only, and these outputs are internal to the FTQ |
| Not run | A functional bin of a mode change with nothing in flight (`mode_change.*.idle`) exists only once a run hits it, so `make coverage` cannot report one that no run reaches. The run on `234cf67` reached five of the six (not shared to single-thread) | the harness creates these bins when the mode change starts, and they are not in the test plan |
| Not run | Metal fill is off in the flow | the flow has no ASAP7 fill rules |
| Not run | Gate-level replay (`make gls`) compares every output bit outside the don't-care table of `doc/interface.rst`, and a listed field is checked only in the cycles in which its qualifier is 1. The 75 replays of the release (commit `97955b0`, one to eleven tests a unit, all passing) never checked these fields, because their qualifier was never 1: in `chj_btb` the fourth sorted hit, in `chj_tage` the provider of slot 1 and the training reads of slot 1 and of table 6 of slot 0, in `chj_train` the BTB write of way 3, the TAGE writes of slot 1 and of tables 4 to 6 of slot 0, lane 0 of the PBT confidence updates and load-to-jalr records and lane 1 of the use-alternate steps, in `chj_apb_regs` the flush command fields and in `chj_iso_ctrl` the flop clear of thread 0, which the replays of the current RTL check in 297 cycles. Twelve of the 75 replays cover only the first 8,000 to 20,000 cycles of their trace. The routed netlists of `chj_btb`, `chj_ittage` and `chj_tage`, and of the `chj_hist` layout of commit `c9f75b2`, were replayed on the commits of their layouts, and the whole block has not been replayed | the replays take each unit alone with recorded two-state inputs, so an unknown value in a masked field never reaches another unit, and nothing but the replay reads the table. Icarus replays the larger netlists at under 20 cycles a second on the shared machine (`chj_corr` and `chj_dep_pred` took 555 s and 592 s for the 9,813 cycles of `readahead_contention`, recording included), so long traces are cut with `GLS_REPLAY_CYCLES` |
| Not run | The arbiter's credit floor and the FTQ pointer check are proved by induction only at reduced sizes (a window of 20 with a floor of 9; an FTQ of 8 with 5-bit FSNs). At the shipped sizes they are bounded, at depths 30 and 24, and depth 30 does not reach the arbiter's floor, which needs 34 | k-induction at the shipped sizes gave no answer in 9 minutes, and abc bmc3 passed depth 32 of the arbiter only after 32 minutes (runs outside the make targets, described in commit `60ce802`); the reduced sizes keep the same rules, as the verification document explains |
| Not run | The FTQ payload proof (`ftq.sby`) is proved by induction only at a reduced size (FTQ of 8, 5-bit FSNs). At full size it is bounded at depth 7 with its lemmas (abc bmc3, 2,156 s on commit `d8f4118`). The proof assumes that a block-end record of a block arrives only when the block has nothing more to send, and it holds the mode, so mode changes are checked only in simulation | the rule is stated on the FTQ's issue pointers, output stages and pending replays, which follow the transfers and replays at the ports. The SVA form runs in every harness test on the blocks that it picks by start PC |
| Not run | The correspondence FSN rule (`corr.sby`) is proved by induction only at reduced size (FTQ of 4, 5-bit FSNs, POT and PBT of 4 entries, target arrays cut out). At full size it is bounded at depth 4, the first at which a result can be used. The proofs show that a used result is right, not that a result is used whenever it should be. The target of a used result (`ap_target`) is bounded only, and the tracked list takes the POT entry's key registers, its allocation strobe and the walk clear from the RTL, not from the ports | at full size the same tasks by induction (smtbmc bitwuzla, depth 2, runs outside the make targets described in commit `4adff4f`) proved `ap_use` with the table and stage lemmas assumed in 563 s, but gave no answer in 20 minutes for the stage lemmas, the tracked list and the rule itself, and in 25 minutes for the table lemmas; the reduced sizes keep the same rules, as the verification document explains. A list that loses an instance passes the proofs, so only the testbenches and the harness check that the POT keeps every instance |
| Not run | The core units are proved with their own assertions ignored | the Yosys front end does not read `$onehot0` and some other SVA that the units use |
| Not run | The dependence window, the engine and the correspondence unit take a redirect's squash from the package's low-bit function `fsn_squashed`, which is exact only for a redirect whose FSN is in flight, as every redirect that the FTQ accepts is. Against the full-width rule from head, the FTQ checks the function in simulation (`a_snoop_drop_split`, `a_withdraw_split`, `a_pending_cancel_split`), and the correspondence checker checks that each instance in the POT list of one tracked entry is one that the full-width rule keeps, in its place (`ap_shadow`, in every harness test, and proved at the reduced size of `corr.sby`). The window and the engine have no such check, and the FTQ payload proof reads the unit with its assertions ignored | the window, the engine and the predictor have no head input, which keeps their redirect paths short, so they cannot check the rule themselves. The correspondence unit keeps the head input for start redirects, and its own assertions check only that a squash spans at most the queue depth (`a_span_in_range`) |
| Not run | Mutant row 25 lies in the package's shared bit pick (`set_below`), which the L0 BTB, the dependence window and table and the engine use, but keeps its dependence-predictor label and its test (`window_alias`), which exercises the newest-producer choice of load-to-load links only | the row was drawn on a dependence-predictor line whose statement the package's shared picks now hold. The random jump targets are code addresses and never equal a window value |
| Not run | `walk_rows` sees only the BTB rows of a selective walk at the ports; the bimodal, TAGE and ITTAGE rows are checked in the model, which the design is held to by the comparison. In `selflink_list` simple results are never used, because they finish after their call is predicted, so a self-link fault is caught when its result is written. The cache-slot contest bin is inferred without the replay-skip state | the ports show no other table's rows, and the bins are counted from the ports and the model |
