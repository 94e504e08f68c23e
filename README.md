# Chojnice-BPU

Chojnice-BPU is the decoupled branch prediction unit of a two-thread SMT RV64GC core, written in
SystemVerilog for ASAP7 at about 400 MHz. Every cycle it picks one thread, predicts one fetch block
of up to 32 bytes for it and writes the block into a 64-entry fetch target queue, from which the
blocks go to the instruction cache. The queue keeps each block until the core retires it, so that a
redirect can restore the block's history and return stack and retire can train the tables with
what the prediction saw. A dependence-based pre-computation engine runs the load chains that end
in indirect calls ahead of the calls and supplies their targets.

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

## What works today

| feature | state |
|---|---|
| Prediction pipeline s0 to s2, 64-entry zero-bubble L0 BTB, 2-bubble override | built, tested at the top level |
| 4,096-entry 4-way main BTB in RAM wrappers, hit sorting, straddling branches | built, tested at the top level |
| TAGE: context-tagged bimodal base and six tagged tables on 8 to 256 history bits, use-alternate per context | built, tested at the top level |
| Global and path histories with folded registers, checkpoint and exact repair on every redirect | built, own testbench, top level and proof |
| ITTAGE: four tables on path histories of 4 to 32 taken branches, trained on its own prediction | built, tested at the top level |
| Return stacks: 32-entry committed stack and 32-entry speculative queue per thread, bottom-of-stack repair, context tags | built, own testbench, top level and proof |
| Dependence predictor with filtered 8-entry learning queues, pre-computation engine (8 chains, two address generators, stride lookahead) and correspondence unit (POT, PBT, wait rule, FSN wraparound scrub) | built, correspondence testbench and top level |
| 64-entry FTQ: squash, replay, start, two retires a cycle, issue with backpressure, snoop checks | built, own testbench and top level |
| Retire training with write filtering and two-cycle write slots for TAGE and ITTAGE allocation | built, tested at the top level |
| SMT arbiter with stall-aware round-robin on registered stall hints and the 15-of-32 credit guarantee | built, tested at the top level |
| Single-thread, shared and partitioned modes, with every index bit that partitioned mode gives up kept in the tag, mode changes under traffic, flush commands, selective walks, context-ID reuse | built, tested at the top level |
| APB registers behind one wait state, 40 event counters per thread (indirect mispredictions split by cause), C header `sw/chj_bpu_regs.h` | built, tested at the top level |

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
make pnr UNIT=chj_tage           # layout of one unit, then make pnr-report (outside CI)
make gls                         # gate-level replay of chj_iso_ctrl in Icarus (outside CI)
```

`.ci/run` installs the tools with `dv/scripts/setup_tools.sh` into `$CHJ_TOOLS` (default
`/tmp/chj-tools`) and runs the test command above.

`make lint` runs Verilator `-Wall` and slang on the simulation build and on the synthesis build,
with the waivers and their reasons in `rtl/lint_waivers.vlt`. `make elab` reads the design into
Yosys with `read_slang` and fails on a latch, a combinational loop, an undriven or a multiply
driven net. `make test` runs the RAM and primitive unit tests, the trace library tests, the
reference model's self-tests, the FTQ, history, return-stack and correspondence testbenches (each
with its own scoreboard), the random and directed top-level tests against the C++ reference model
(`dv/tests/top_tests.txt`), and the RISC-V program tests (`dv/tests/program_tests.txt`), in which
the harness replays Spike commit logs of the programs in `dv/tests/cases/` as the retire and load
streams. Every top-level test compares each fetch request and each pre-computation request with
their transfer cycles, and every APB read, with the C++ reference model in `dv/model/`, which was
written from the specification without reading the RTL. Assertions are on in every simulation.

`make formal` runs the SymbiYosys proofs that finish within a few minutes: the FIFO, round-robin
arbiter, priority encoder and population count, and the exact repair of the histories and the
return stacks on every redirect, each by induction. The same properties run as concurrent SVA in
every harness test. `make coverage` builds every testbench with Verilator coverage and reports line
and branch figures per RTL file beside the harness's functional bins.

`make mutants` applies the deliberate test bugs of `dv/mutants/mutants.tsv` to copies of the
repository and checks that the test named in each row fails on it. CI runs every row of the units
whose own tests pass, each against the shortest test that kills it. Top-level rows build their own
harness without C++ optimization and reuse the objects that `make test-top` left.

Spike is not a Debian package. `dv/scripts/setup_tools.sh` installs the `spike` package from PyPI
("Python bindings of Spike"), which carries a Spike executable, and uses that executable. The
package needs Python 3.10 to 3.12 and Debian's `device-tree-compiler`.

## Measured results

| target | figure | measured by |
|---|---|---|
| at least 0.9 fetch blocks per cycle on a taken-branch loop kernel | 1.000 blocks per cycle | `make perf` (`perf_loop_kernel`) |
| at least 45% of fetch slots for each ready thread | 50.9% (`loop_kernel`) and 49.1% (`hostile_alias`) with one thread training heavily, own write slots counted as the thread's | `make perf` (`perf_share_loop_hostile`) |
| pre-computation cuts indirect mispredictions by at least a third, `pce_en` 1 against 0 in the same build | 41.4% over the four dispatch programs with randomly ordered types together (4,337 to 2,543): `vcall_array_random` 201 to 124 (38.3%), `vcall_list_random` 220 to 139 (36.8%), `vcall_array_shuffled` 1,961 to 1,076 (45.1%), `vcall_list_shuffled` 1,955 to 1,204 (38.4%) | `make perf` (`dv/scripts/run_pce_perf.sh`) |
| partitioned mode: thread 0's stream bit-identical with thread 1 idle or hostile | 186,474 requests of thread 0 (fetch and pre-computation, with their transfer cycles) bit-identical in 8 runs against 2 references with thread 1 idle; thread 1 ran `hostile_alias`, dispatch programs, `jump_table` and `loop_kernel`, with flushes, context-ID reuse and chains | `make isolation` |
| TAGE mispredicts less than the bimodal base alone | `nested_loops` 373 of 1,706 conditional branches against 431 with the bimodal base alone; `jump_table` 3 of 3,003 against 3 | `make perf` (`perf_mispredicts_*`), the bimodal figures once on an earlier build without the tagged tables |
| about 400 MHz on ASAP7 | not met at unit level before placement: `chj_pce` -265.6 ps and `chj_ftq` -276.2 ps at 2.5 ns WC, the other units timed alone with positive register slack except `chj_corr` and `chj_dep_pred`, whose runs did not finish (tables in `doc/verification.rst`, the FTQ and training figures taken after the unit splits, the others before the review fixes and the splits); the whole design has not been synthesized to the end | `make synth-units` |

`make perf` also prints, for every program, the conditional, indirect and return mispredictions
from the APB counters (`perf_mispredicts_*`), the indirect mispredictions split by cause and the
learning requests filtered and dropped. With pre-computation on, the remaining indirect misses of
the four random-order programs are mostly FSN mismatches (92 to 975 a program, results that come
after their call was predicted) and wait-limit misses (26 to 295). No learning request was lost
in those runs, and the worst program, `vcall_list_sorted`, lost 28 (under 0.2%).

## Known issues

| issue | reason |
|---|---|
| The whole design has not been synthesized to the end (`make synth`) | the per-unit mapping of the hierarchical run took over an hour on a loaded machine; `chj_corr` and `chj_dep_pred` also have no `make synth-units` figures, because their first runs were stopped from outside during mapping |
| Setup fails at unit level before placement: `chj_pce` -265.6 ps at WC and -298.5 ps at BC (two carry chains in series from the stride stage into the event outputs, and the redirect and head FSN into the chain table), `chj_ftq` -276.2 ps (the s2 write index drives the write address pins of 52 macros from one cell), and `chj_train` (102.8 ps, `i_rec` through both lanes into the update queue, accumulators and filters), `chj_pce_stride` (166.5 ps) and `chj_ras` (250.6 ps) stay below the 250 ps aim | the FTQ entry enables now come from decoded tail flops, but the macro address net has not been split; the training queue, pointer and filter changes have not been synthesized again; the other unit figures were taken before the unit splits and the review fixes |
| The registered stall hint and the shortened redirect checks have not been timed at the top. At unit level the input-output paths of `chj_ftq_ptrs` reach -257.0 ps and those of `chj_ftq` -446.1 ps (`i_snoop` to `o_snoop_chk`) | the snoop check and the redirect broadcast are combinational by the interface; inside `chj_ftq` the redirect and retire paths into registers keep more than 250 ps |
| Storage has not been moved into RAM macros: the largest flop arrays are in training (6,690 flop bits), the return stacks (6,372), the engine (6,014), the L0 (4,752), the FTQ (4,521) and the stride table (3,819) | not yet designed; arrays with several read ports in one cycle (dependence table, POT, L0) must stay in flops |
| The `chj_tage` layout (`make pnr UNIT=chj_tage`) stopped in clock-tree synthesis (RSZ-0060, maximum buffer count) after the macro-to-output paths failed by about 519 ps; no unit has been routed and the top has not been assembled | the clock tree adds delay to the macros while the output delay is measured from the ideal clock; one attempt so far |
| Metal fill is off in the flow | the flow has no ASAP7 fill rules |
| Gate-level simulation covers only `chj_iso_ctrl` (`make gls`, one test of 4,335 cycles, every output known and equal after reset); no netlist of the other units or of the whole block has been replayed, and none with redirects, chains or partitioned mode in its recorded traffic | the recorder and the replay testbench exist for that unit only |
| `make coverage` has not completed a run over the whole `make test`. A partial run on the RTL before the review fixes left `chj_ram_1p` and `chj_ram_1r1w` at 3 of 6 line points and 8 of 10 branch points | one coverage harness build took about 35 minutes on the loaded machine |
| Functional bins not hit: the chain abort by the FSN scrub, and four redirect bins of thread 1 in single-thread mode | no test keeps a chain alive while its thread's FSN moves a quarter of the range; the block drops thread 1's inputs in single-thread mode |
| The arbiter's 15-of-32 proof (`smt_arb.sby`) is undecided, so `make formal-long` fails. The FTQ pointer check is bounded at depth 24 | abc pdr stops at frame 35 after 30 to 40 minutes; counting charges over a 32-cycle window is hard for the SAT engines. The SVA forms run in every harness test |
| No proof of the FTQ payload (a tracked block from write to fetch and retire) or of the correspondence unit's FSN rule | not done yet |
| The core units are proved with their own assertions ignored, and the arbiter checker reads `i_pipe_inflight` as a count from 0 to 2 and `i_walk_charge` as the clean-walk charge | the Yosys front end does not read `$onehot0` and some other SVA that the units use; those two ports are not described in the specification |
| A thread held by the two-cycle hold rule is not covered by the 15-of-32 guarantee in a window that contains a held cycle: `hold_mutual` prints 14 as the lowest charge of a window in which a thread had a request in every cycle | a held thread wants nothing, by the rule; the measured shares stay above 49% |
| Return mispredictions rise with pre-computation on in `vcall_array_shuffled` (316 of 3,862 against 15 with it off) | the model and the design agree; the cause has not been found |
| `launch_dropped` is large under the dispatch programs (4,243 to 11,415 a run) | two launches a lane and eight chains; the launch width and the chain count were not changed |
| A learning request is also filtered when its link has lost confidence since the producer's launch read, so that learning waits until the producer is snooped again | the filter reads a snapshot taken at the producer's launch read; each producer-window entry carries 96 bits for it |
| TAGE does not mispredict less than the bimodal base on `jump_table` (3 against 3) | all three are first encounters of a branch, which no history predictor removes |
| The PBT keeps only the latest completion per jalr, so a function-pointer load in the jalr's own block can replace a result that would have been used | a second result slot per source was not specified |
| Mutant row 25's test exercises the newest-producer choice of load-to-load links only, not of load-to-jalr links | the random jump targets are code addresses and never equal a window value |
| Bimodal and BTB updates are built from the row read at prediction | when two blocks in flight share a row, the later write wins |
| A start redirect discards the training of a partly retired head block | the block never sends its block-end record |
| The assertion check that a flop clear leaves no matching entry is written out again in `chj_corr_pot`, `chj_corr_pbt`, `chj_pce_stride` and `chj_dep_pred` | one shared checker module would serve; not factored yet |
| The unit testbenches take no waveform option | a waveform needs dump calls at every clock edge in each testbench |
| `.ci/run` takes about 29 minutes (the make command took 1,754 s in the last run on a clean clone with an empty HOME), close to the half hour it must stay under | the 30 mutant rows take 11 minutes, because each top-level row builds its own harness |
