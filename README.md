# Chojnice-BPU

Chojnice-BPU is the decoupled branch prediction unit of a two-thread SMT RV64GC core, written in
SystemVerilog for ASAP7 at about 400 MHz. Every cycle it picks one thread, predicts one fetch block
of up to 32 bytes for it and writes the block into a 64-entry fetch target queue, from which the
blocks go to the instruction cache. The queue keeps each block until the core retires it, so that a
redirect can restore the block's state and retire can train the tables with what the prediction saw.

```
             APB ──► chj_apb_regs ◄── events
                          │ ctrl / status
                          ▼
 start, redirect ──► chj_iso_ctrl (modes, ASID map, walker) ──► walk, epochs, context
                          │
            ┌─────────────┴──────────────┐
            ▼                            ▼
       chj_smt_arb ── prediction slot ──► chj_pred_pipe  s0 ─► s1 ─► s2 ──► chj_ftq ──► fetch request
            ▲  cache slot                   │  │    │        │ override      │   ▲
            │                          chj_l0_btb  chj_btb   chj_tage       │   │ redirects
            │                          (s0 loop)   (SRAM)    (bimodal)      │   │ retire x2
            │                                         ▲         ▲           ▼   │
            └──────── write slot ─────────────────── chj_train ◄── metadata ────┘
```

## What works today

| feature | state |
|---|---|
| Prediction pipeline s0 to s2, 64-entry zero-bubble L0 BTB, 2-bubble override | built, tested at the top level |
| 4,096-entry 4-way main BTB in RAM wrappers (one array per way), hit sorting, straddling branches | built, tested at the top level |
| Bimodal base table, 2,048 rows, context-tagged rows | built, tested at the top level |
| 64-entry FTQ: squash, replay, start, two retires a cycle, issue with backpressure | built, own testbench and top level |
| Retire training with write filtering, allocation filter and per-thread update queues | built, tested at the top level |
| SMT arbiter with stall-aware round-robin and the 15-of-32 credit guarantee | built, tested at the top level |
| Single-thread and shared modes, mode change under traffic, reset walk, per-thread walk epochs | built, tested at the top level |
| APB registers and 28 event counters per thread, C header `sw/chj_bpu_regs.h` | built, tested at the top level |
| TAGE tagged tables and histories, ITTAGE, return stacks | specified, not built |
| Dependence predictor, pre-computation engine, correspondence unit | specified, not built |
| Partitioned mode, flush commands, selective walks | specified, not built |

The specification is in `doc/`: `interface.rst` (ports, contracts, registers), `architecture.rst`
(units, tables, cycle rules), `verification.rst` (test plan) and `design_review.rst`.

## Using it

```
dv/scripts/setup_tools.sh        # RISC-V compiler, device-tree compiler and Spike, once
make lint test elab mutants MUTANT_FLAGS=--no-baseline   # the test command that CI runs
make perf                        # measured targets
make mutants-all                 # every mutant row, including those caught at the top level
make synth                       # OpenROAD flow synthesis and timing on ASAP7 (outside CI)
```

`.ci/run` installs the tools with `dv/scripts/setup_tools.sh` into `$CHJ_TOOLS` (default
`/tmp/chj-tools`) and runs the test command above.

`make lint` runs Verilator `-Wall` and slang on the simulation build and on the synthesis build,
with the waivers and their reasons in `rtl/lint_waivers.vlt`. `make elab` reads the design into
Yosys with `read_slang` and fails on a latch, a combinational loop, an undriven or a multiply
driven net. `make test` runs the RAM and primitive unit tests, the trace library tests, the reference model's
self-test, the FTQ testbench, the random top-level tests against the C++ reference model
(`dv/tests/top_tests.txt`), and the RISC-V program tests (`dv/tests/program_tests.txt`), in which
the harness replays Spike commit logs of the programs in `dv/tests/cases/` as the retire stream.
Every top-level test compares each fetch request, its acceptance cycle, and every APB read with the
C++ reference model in `dv/model/`, which was written from the specification without reading the
RTL. Assertions are on in every simulation.

`make mutants` applies the deliberate test bugs of `dv/mutants/mutants.tsv` to copies of the
repository and checks that the named test fails on each. CI runs the rows caught by unit
testbenches. The rows caught by the top-level tests need a full Verilator build of the top each, so
they run in `make mutants-all`, outside CI.

Spike is not a Debian package. `dv/scripts/setup_tools.sh` installs the `spike` package from PyPI
("Python bindings of Spike"), which carries a Spike executable, and uses that executable. The
package needs Python 3.10 to 3.12 and Debian's `device-tree-compiler`.

## Measured results

| target | figure | measured by |
|---|---|---|
| at least 0.9 fetch blocks per cycle on a taken-branch loop kernel | 1.000 blocks per cycle | `make perf` (`perf_loop_kernel`) |
| at least 45% of prediction slots for each ready thread, one thread training heavily | 50.9% (`loop_kernel`) and 49.1% (`hostile_alias`), own write slots counted as the thread's | `make perf` (`perf_share_loop_hostile`) |
| pre-computation cuts indirect mispredictions by a third | not measured, engine not built | |
| partitioned mode bit-identical for thread 0 | not measured, mode not built | |
| about 400 MHz on ASAP7 | setup met at 2.5 ns at the WC corner after synthesis, worst slack +52 ps, before placement and without wire delay | `make synth` |

`make synth` gives 109,044 cells, 35 RAM macros and 41,119 um2 for the whole design. Nothing has
been placed or routed yet.

## Known issues

| issue | reason |
|---|---|
| TAGE tagged tables and histories, ITTAGE and the return stacks are not built | scheduled after the main path. Checkpoints are stored as zero and returns are predicted from the BTB target |
| Dependence predictor, pre-computation engine and correspondence unit are not built | the snoop and pre-computation response inputs are ignored and `o_pcl_req_valid` stays 0 |
| Partitioned mode is not built | a CTRL write of mode 2 returns PSLVERR |
| Flush commands and selective walks are not built | a FLUSH write returns PSLVERR. A thread's ninth ASID reuses a context ID without a flush, so it can hit entries left by the ASID it replaced, which breaks isolation between those two tenants |
| The pre-computation target and the partitioned bit-identity target are not measured | their units are not built |
| No layout run (`make pnr`), no gate-level test, no coverage and no formal target | not yet attempted. Synthesis timing is before placement, so wire delay is missing |
| The APB read path from `i_paddr` to `o_prdata` is combinational and has 52 ps of slack at synthesis | it is likely to fail after placement; registering the read data needs a wait state on PREADY |
| The 15 mutant rows caught by the top-level tests are not run in CI | each needs a full Verilator build of the top, which CI's time budget does not hold. `make mutants-all` killed all 18 rows |
| Design-review row 9 (walk epoch) cannot be reached from the ports in this build | a mode change drains the FTQ and training before its walk. The epoch compare matters once selective walks exist |
| The BTB victim counter and the L0 round-robin pointer are shared by both threads | partitioned mode will need them split per thread |
| Bimodal and BTB updates are built from the row read at prediction | when two blocks in flight share a row, the later write wins |
| A start redirect discards the training of a partly retired head block | the block never sends its block-end record |
| A mispredict below a pending replay slot sends the start of the block again | the core already holds those bytes and must drop them |
