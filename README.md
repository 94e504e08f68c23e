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
| APB registers behind one wait state, 29 event counters per thread, C header `sw/chj_bpu_regs.h` | built, tested at the top level |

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

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
