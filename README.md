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
| 64-entry FTQ: squash, replay, start, two retires a cycle, issue with backpressure, snoop checks | built, own testbench, top level and bounded proofs |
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
make gls GLS_UNIT=chj_hist       # gate-level replay of one unit in Icarus (outside CI)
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
return stacks on every redirect, each by induction. `make formal-long` runs the rest: the
arbiter's 15-of-32 floor, the FTQ pointers, the FTQ payload of a tracked block from its write to
its fetch request and retire record, and the correspondence unit's FSN rule. The same properties
run as concurrent SVA in every harness test. `make coverage` builds every testbench with Verilator
coverage and reports line and branch figures per RTL file beside the harness's functional bins.
It leaves out assertion code and the points that the verification document lists as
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
| at least 45% of fetch slots for each ready thread | 50.9% (`loop_kernel`) and 49.1% (`hostile_alias`) with one thread training heavily, own write slots counted as the thread's | `make perf` (`perf_share_loop_hostile`) |
| pre-computation cuts indirect mispredictions by at least a third, `pce_en` 1 against 0 in the same build | 41.4% over the four dispatch programs with randomly ordered types together (4,337 to 2,543): `vcall_array_random` 201 to 124 (38.3%), `vcall_list_random` 220 to 139 (36.8%), `vcall_array_shuffled` 1,961 to 1,076 (45.1%), `vcall_list_shuffled` 1,955 to 1,204 (38.4%) | `make perf` (`dv/scripts/run_pce_perf.sh`) |
| partitioned mode: thread 0's stream bit-identical with thread 1 idle or hostile | 186,474 requests of thread 0 (fetch and pre-computation, with their transfer cycles) bit-identical in 8 runs against 2 references with thread 1 idle; thread 1 ran `hostile_alias`, dispatch programs, `jump_table` and `loop_kernel`, with flushes, context-ID reuse and chains | `make isolation` |
| TAGE mispredicts less than the bimodal base alone | `nested_loops` 373 of 1,706 conditional branches against 431 with the bimodal base alone; `jump_table` 3 of 3,003 against 3 | `make perf` (`perf_mispredicts_*`), the bimodal figures once on an earlier build without the tagged tables |
| about 400 MHz on ASAP7 | not met at unit level before placement: registered paths of `chj_ftq` -276.2 ps at 2.5 ns WC, and `chj_train` (102.8 ps, before its last change) below the 250 ps aim; every other unit timed alone keeps at least 250 ps on its registered paths, `chj_dep_pred` has no figure, and the whole design has not been synthesized to the end (tables in `doc/verification.rst`) | `make synth-units` |

`make perf` also prints, for every program, the conditional, indirect and return mispredictions
from the APB counters (`perf_mispredicts_*`), the indirect mispredictions split by cause and the
learning requests filtered and dropped. With pre-computation on, the remaining indirect misses of
the four random-order programs are mostly FSN mismatches (92 to 975 a program, results that come
after their call was predicted) and wait-limit misses (26 to 295). No learning request was lost
in those runs, and the worst program, `vcall_list_sorted`, lost 28 (under 0.2%).

## Known issues

| issue | reason |
|---|---|
| The whole design has not been synthesized to the end (`make synth`), and `chj_dep_pred` has no `make synth-units` figure | technology mapping (abc) of `chj_dep_pred` alone ran for more than two hours and of `chj_corr` for about 40 minutes on the loaded machine; the hierarchical whole-design run maps the same logic. The logic that mapping is slow on has not been restructured |
| Setup fails at unit level before placement: `chj_ftq` -276.2 ps (the s2 write index drives the write address pins of 52 macros from one cell), and `chj_train` (102.8 ps, `i_rec` through both lanes into the update queue) stays below the 250 ps aim | the macro address net has not been split; the training queue, pointer and filter changes have not been synthesized again |
| The `chj_pce` figures (356.0 ps on its registered paths) come from a run mapped for area (`ABC_AREA=1`) | the run mapped for speed was still in technology mapping after 40 minutes on the loaded machine |
| The registered stall hint and the shortened redirect checks have not been timed at the top. At unit level the input-output paths of `chj_ftq_ptrs` reach -257.0 ps and those of `chj_ftq` -446.1 ps (`i_snoop` to `o_snoop_chk`) | the snoop check and the redirect broadcast are combinational by the interface; inside `chj_ftq` the redirect and retire paths into registers keep more than 250 ps |
| Only the PBT targets moved into RAM (two 32 x 38 arrays on `fakeregfile_32x46` macros); the dependence-table links (9,472 flop bits) stay in flops | the dependence table's shared port reads and writes a set in one cycle, so a RAM needs the port to read a cycle ahead, a change of the cycle rules that is proposed (architecture, Storage) but not specified |
| The FTQ's truncated ends (2,752 flop bits) stay in flops | they fit two 1R1W arrays, one per FTQ half, without a cycle change; not moved yet |
| The POT, the PBT keys, the L0, the return stacks, the stride table, the histories and the event counters stay in flops | each is searched, cleared in one cycle, or read or written more than once a cycle (architecture, Storage) |
| The `chj_tage` layout (`make pnr UNIT=chj_tage`) misses timing in its second attempt: -163.2 ps setup at WC after placement (`i_use_alt_upd` to `use_alt_r`), and after clock-tree synthesis -1.6 ps setup and -268.2 ps hold on the TAGE response outputs; global routing finished with no overflow. No unit has been routed to the end and the top has not been assembled | the tree reaches the macros with 428 ps of skew, and the use-alternate update path has about 1.5 ns of logic after its input; neither has been restructured |
| Metal fill is off in the flow | the flow has no ASAP7 fill rules |
| Gate-level replay (`make gls`) passes for seven units before placement (`chj_iso_ctrl`, `chj_hist`, `chj_ras`, `chj_smt_arb`, `chj_pce_launch`, `chj_pce_port`, `chj_corr_check`) in the runs listed in the verification document. The other units, the routed netlists and the whole block have not been replayed, and units with RAM macros (`chj_btb`, `chj_tage`, `chj_ittage`, `chj_ftq`) cannot be | the replay has no simulation models of the macros; no unit has been routed; each unit's synthesis takes minutes to a quarter of an hour on the loaded machine |
| No whole `make coverage` run has been made with the closure tests `chain_scrub` and `btb_type7` in the list. The recorded figures merge the whole run before them with a separate coverage run of the two tests on the same RTL: every file at 100% of its line and branch points after the points that the verification document lists as unreachable, and every functional bin but the four that cannot be hit | a coverage harness build takes 35 to 50 minutes on the loaded machine, and the whole run about 90 |
| Two flags that only assertions read (`ckpt_read_missing` in `chj_ftq`, `meta_read_missing` in `chj_ftq_retire`) are computed outside `` `ifndef SYNTHESIS ``, so their blocks count in the coverage figures and their set arms are listed as unreachable | not yet moved under it, which is an RTL change |
| The arbiter's 15-of-32 proof (`smt_arb.sby`) is undecided, so `make formal-long` fails. The FTQ pointer check is bounded at depth 24 | abc pdr stops at frame 35 after 30 to 40 minutes, also with the three run lemmas added to the floor; counting charges over a 32-cycle window is hard for the SAT engines. The SVA forms run in every harness test |
| The FTQ payload proof (`ftq.sby`) is bounded at depth 7 (abc bmc3, 28 minutes; a longer run reached depth 8), not proved by induction | the payload sits in the unit's RAM arrays, which a checker on the unit's ports cannot tie to its tracked block, so no induction depth closes; frames 5 to 7 took 9 to 12 minutes each on the shared machine. The SVA form runs in every harness test on the blocks that it picks by start PC |
| The correspondence FSN proof (`corr.sby`) is undecided, so `make formal-long` fails on it. Its base case passes at depths 2 and 3 | the induction step gave no answer with yices in 25 minutes at depth 3 and in 16 minutes at depth 2, nor with bitwuzla in 24 minutes at depth 3; it spans the PBT and POT flops and their s1 correction, and no abstraction has been tried. The SVA form runs in every harness test |
| The core units are proved with their own assertions ignored | the Yosys front end does not read `$onehot0` and some other SVA that the units use |
| A thread held by the two-cycle hold rule is not covered by the 15-of-32 guarantee in a window that contains a held cycle: `hold_mutual` prints 14 as the lowest charge of a window in which a thread had a request in every cycle | a held thread wants nothing, by the rule; the measured shares stay above 49% |
| Return mispredictions rise with pre-computation on in `vcall_array_shuffled` (316 of 3,862 against 15 with it off) | two blocks in flight that allocate in one BTB set pick the same way from the summary read at prediction, the later write erases the earlier, and the allocation filter then keeps the lost return from being allocated again. A victim rule that skips ways named by the filter entries of either thread brings returns back to 15 to 17 in a model experiment; it is not specified yet |
| `launch_dropped` is large under the dispatch programs (4,243 to 11,415 a run) | two launches a lane and eight chains; the launch width and the chain count were not changed |
| A learning request is also filtered when its link has lost confidence since the producer's launch read, so that learning waits until the producer is snooped again | the filter reads a snapshot taken at the producer's launch read; each producer-window entry carries 96 bits for it |
| TAGE does not mispredict less than the bimodal base on `jump_table` (3 against 3) | all three are first encounters of a branch, which no history predictor removes |
| The PBT keeps only the latest completion per jalr, so a function-pointer load in the jalr's own block can replace a result that would have been used | a second result slot per source was not specified |
| Mutant row 25's test exercises the newest-producer choice of load-to-load links only, not of load-to-jalr links | the random jump targets are code addresses and never equal a window value |
| Bimodal and BTB updates are built from the row read at prediction | when two blocks in flight share a row, the later write wins |
| A start redirect discards the training of a partly retired head block | the block never sends its block-end record |
| `chj_dep_pred` still writes out its own check that a flop clear leaves no matching entry, while `chj_corr_pot`, `chj_corr_pbt` and `chj_pce_stride` use the shared checker `chj_clear_check` | not moved to the checker yet |
| The unit testbenches take no waveform option | a waveform needs dump calls at every clock edge in each testbench |
| `.ci/run` is close to the half hour it must stay under: on a clean clone with an empty HOME its make command took 1,810 s (30 min 28 s in all) while a layout, a unit synthesis and a `make perf` run shared the machine | the mutant rows took 702 s of it; the unit-testbench rows still build their testbenches from scratch |
