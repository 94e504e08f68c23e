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
| Global and path histories with folded registers, checkpoint and exact repair on every redirect | built, own testbench and top level |
| ITTAGE: four tables on path histories of 4 to 32 taken branches | built, tested at the top level |
| Return stacks: 32-entry committed stack and 32-entry speculative queue per thread, bottom-of-stack repair, context tags | built, own testbench and top level |
| Dependence predictor, pre-computation engine (8 chains, two address generators, stride lookahead) and correspondence unit (POT, PBT, wait rule, FSN wraparound scrub) | built, correspondence testbench and top level |
| 64-entry FTQ: squash, replay, start, two retires a cycle, issue with backpressure, snoop checks | built, own testbench and top level |
| Retire training with write filtering and two-cycle write slots for TAGE and ITTAGE allocation | built, tested at the top level |
| SMT arbiter with stall-aware round-robin and the 15-of-32 credit guarantee | built, tested at the top level |
| Single-thread, shared and partitioned modes, mode changes under traffic, flush commands, selective walks, context-ID reuse | built, tested at the top level |
| APB registers behind one wait state, 40 event counters per thread, C header `sw/chj_bpu_regs.h` | built, tested at the top level |

The specification is in `doc/`: `interface.rst` (ports, contracts, registers), `architecture.rst`
(units, tables, cycle rules), `verification.rst` (test plan) and `design_review.rst`.

## Using it

```
dv/scripts/setup_tools.sh        # RISC-V compiler, device-tree compiler and Spike, once
make lint test elab mutants MUTANT_FLAGS=--no-baseline   # the test command that CI runs
make perf                        # measured targets
make isolation                   # partitioned-mode bit-identity of thread 0's stream
make mutants-all                 # every mutant row
make synth                       # OpenROAD flow synthesis and timing on ASAP7 (outside CI)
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
| at least 45% of fetch slots for each ready thread | 50.9% (`loop_kernel`) and 49.1% (`hostile_alias`) with one thread training heavily, own write slots counted as the thread's; lowest 51.1% for thread 0 in 1,000-cycle windows inside thread 1's flush walks | `make perf` (`perf_share_loop_hostile`), `make test-programs` (`walk_share_loop_hostile`) |
| pre-computation cuts indirect mispredictions by at least a third, `pce_en` 1 against 0 in the same build | 41.2% over the four dispatch programs with randomly ordered types together: `vcall_array_random` 201 to 189 (6.0%), `vcall_list_random` 220 to 194 (11.8%), `vcall_array_shuffled` 1,961 to 1,084 (44.7%), `vcall_list_shuffled` 1,955 to 1,085 (44.5%) | `make perf` (`dv/scripts/run_pce_perf.sh`) |
| partitioned mode: thread 0's stream bit-identical with thread 1 idle or hostile | 188,254 requests of thread 0 (fetch and pre-computation, with their transfer cycles) bit-identical in 8 runs against 2 references with thread 1 idle; thread 1 ran `hostile_alias`, dispatch programs, `jump_table` and `loop_kernel`, with flushes, context-ID reuse and chains | `make isolation` |
| TAGE mispredicts less than the bimodal base alone | `nested_loops` 373 of 1,706 conditional branches against 431 with the bimodal base alone; `jump_table` 3 of 3,003 against 3 | `make perf` (`perf_mispredicts_*`), the bimodal figures once on the build before the tagged tables |
| about 400 MHz on ASAP7 | on the design with the main path, before the pre-computation and isolation units were added: setup met between registers at 2.5 ns at the WC corner, worst slack +264.7 ps, and two input paths failed by 84.3 ps and 48.0 ps (redirect range check into the event counters and into the return-stack prediction register), which the RTL now registers and precomputes; 197,109 cells, 125 RAM macros and 76,076 um2, before placement | `make synth` |

`make perf` also prints the conditional, indirect and return mispredictions of every program from
the APB counters (`perf_mispredicts_*`).

## Known issues

| issue | reason |
|---|---|
| The pre-computation target is met over the four random-order programs together and on the two reshuffled ones, but missed on `vcall_array_random` (6.0%) and `vcall_list_random` (11.8%) | their random type order repeats every round, so ITTAGE already predicts 95% of their calls without pre-computation and little is left to cut |
| TAGE does not mispredict less than the bimodal base on `jump_table` (3 against 3) | all three are first encounters of a branch, which no history predictor removes |
| The whole design with the pre-computation and isolation units has not been synthesized to the end, and the two input-path fixes have not been timed at the top | `make synth` of the design with the pre-computation units was still in ABC mapping after more than an hour when this build was closed |
| Input paths below the 250 ps aim at synthesis (design without the pre-computation and isolation units): `i_icache_stall` to the history registers 92.8 ps, to `pc_r` 112.7 ps, to a BTB macro address 115.2 ps, to a TAGE macro 127.8 ps; redirect FSN to the FTQ tail 139.5 ps, to an ITTAGE macro 206.3 ps and to the L0 247.8 ps | the stall hint and the redirect range check come late and steer the slot choice and the pipeline in their own cycle. Wire delay will reduce these further |
| The pre-computation units are the largest logic of the design | three 64-way reads of the flop dependence table, the POT squash compares on 256 instances, and 64-bit stride addresses. Their area has not been reduced and their layout has not been tried |
| No layout run (`make pnr`), no gate-level test, no coverage and no formal target | not yet attempted |
| The 15-of-32 slot guarantee falls to 14 of 32 for one window when both threads hold two-cycle write slots (allocating updates or walk steps) at a count of 16 | the arbiter lets both go rather than deadlock; the measured shares stay above 49% |
| In partitioned mode the BTB set drops window bit 9 and the tag does not hold it, so two windows 16 KiB apart share entries within a thread's half; the dependence, stride and PBT indices drop one hash bit the same way | only prediction quality is affected, and only in partitioned mode |
| The learning queues overflow under the dispatch programs (`snoops_dropped` 18,535 against 14,254 snoops in `vcall_array_random`, printed by `make test-programs`) | two entries per thread and one learning write a cycle; the counter also counts dropped launch candidates |
| The PBT keeps only the latest completion per jalr, so a function-pointer load in the jalr's own block can replace a result that would have been used | a second result slot per source was not specified |
| A wait in s2 ends only from the cycle after the squash, so a chain that ends in the squash cycle itself leaves the thread waiting for the whole limit | the rule is as specified; the model and design agree |
| `chj_train.sv`, `chj_pce.sv`, `chj_ftq.sv` and `chj_corr.sv` are past the 600-line split guide (1,057, 1,028, 1,027 and 935 lines with assertions) | not split yet |
| The selective-walk step logic is repeated in `chj_btb`, `chj_tage` and `chj_ittage`, and the unit testbenches repeat their option parsing and run loop | one shared walk-step module and one testbench helper would serve; not factored yet |
| Mutant row 25's test exercises the newest-producer choice of load-to-load links only, not of load-to-jalr links | the random jump targets are code addresses and never equal a window value |
| Bimodal and BTB updates are built from the row read at prediction | when two blocks in flight share a row, the later write wins |
| A start redirect discards the training of a partly retired head block | the block never sends its block-end record |
| `.ci/run` takes about 22 minutes (22 min 28 s in the last run), more than the ten minutes it aims at | measured on this 8-core machine on a clean clone with an empty HOME, with other simulations running beside it; the top-level and program tests take most of it, and the 30 mutant rows 6.5 minutes |
