Chojnice-BPU verification
=========================

Chojnice-BPU is verified at the top level against a transaction-level reference model, cycle by
cycle. Predictions must match the model exactly, so every fetch request is compared with its
payload and its transfer cycle. The model and the tests are written from the interface and
architecture documents by engineers who do not read the RTL. Where the RTL and the model
disagree, the specification decides which one is fixed. Expected values always come from the
model or from an independent program run (Spike), never from the design.

Only the FTQ has a testbench of its own (``dv/unit/ftq``), because its squash, replay and retire
rules are the easiest to get wrong and the hardest to reach from the top.

Reference model
---------------

The model lives in ``dv/model`` and is written in C++. You step it once per clock with the port
values of that cycle (``PortsIn`` in ``chj_ports.h``), and it returns the outputs it expects in
that cycle. Inside, it keeps one object per unit of the architecture document (arbiter, pipeline,
L0, BTB, bimodal table, FTQ, training, mode control, registers), each stepped in the order of the
cycle rules. It holds no RAM timing beyond what the cycle rules state.

The model covers everything that is built. It is arranged so that TAGE, the histories, ITTAGE, the
return stacks, the pre-computation path and partitioned mode are added as further unit objects,
without changing how it is stepped.

Harness and core model
----------------------

The harness is C++ on Verilator. It drives every top-level port and, in every cycle, compares every
output with the model: the fetch request with its transfer cycle, the pre-computation request with
its transfer cycle, and the APB read data, ``o_pready`` and ``o_pslverr``. It stops at the first
mismatch and prints the cycle, the port, the expected and actual values, and the last few
transfers of each thread. It also checks two invariants from the outside:

* The FTQ loses, duplicates and reorders no block. Per thread, the sequence of fetch transfers
  after the last redirect must be the sequence of blocks the model predicted, and every block-end
  record must name the oldest block still in flight.
* After every redirect, the model's history and return-stack state equals a replay of the
  surviving path (checked inside the model once those units exist).

The core model in the harness stands for the instruction cache, the core and the load pipeline:

Retire and load streams
  Spike runs each program with ``--log-commits``. The core model replays the commit log as the
  retire stream, one record per control transfer plus the block-end record of every block, at up
  to two records per cycle, and as the snoop stream of completed loads with their effective
  address, immediate and value.

Fetch and the wrong path
  The core model accepts fetch requests with configurable backpressure and stall hints, and reads
  the requested halfwords from the memory image of the ELF file. When a request leaves the
  committed path, it follows the predicted wrong path from the image until a redirect.

Redirects
  A taken branch that the block missed, or a block end on a non-branch, is found by decoding the
  fetched bytes and sent as a predecode redirect after a configurable latency. A wrong direction
  or target is sent as an execute redirect of kind mispredict after a second configurable latency.
  Replays are injected at random points. Each thread starts with a start redirect.

Memory
  Stores are applied to the memory image in retire order. Pre-computation loads are answered from
  the image after a configurable latency, in any order, exactly once each, and with "no
  translation" outside the image's main-memory range and at a configurable rate.

Two-thread mixes run two commit logs, one per thread, in shared mode.

Test programs
-------------

The programs are written by the team and kept in ``dv/tests/cases``. ``dv/scripts/build_cases.sh``
compiles them with ``gcc-riscv64-unknown-elf`` and runs them on Spike at test time. ELF files and
logs are never kept in the repository.

=============================  =================================================================
Program                        Content
=============================  =================================================================
``loop_kernel``                Taken-branch loop kernel for the throughput target
``nested_loops``               Nested loops with conditional exits
``jump_table``                 Switch statements through jump tables
``recursion``                  Recursion deeper than 32 levels
``call_return``                Back-to-back calls and returns, one-block callees
``vcall_array_sorted``         Dispatch through function-pointer tables over an array, types sorted
``vcall_array_random``         The same with randomly ordered types
``vcall_array_interleaved``    The same with interleaved types
``vcall_list_sorted``          Dispatch over a linked list, types sorted
``vcall_list_random``          The same with randomly ordered types
``vcall_list_interleaved``     The same with interleaved types
``straddle``                   4-byte jumps and instructions that straddle a fetch window
``hostile_alias``              Branches that alias in every predictor table
=============================  =================================================================

Tests
-----

Every test runs with assertions on and compares with the model throughout. Random tests use
fixed seeds listed in the test, so a failure is always reproduced by the same command.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it drives and checks
     - State
   * - Programs, single thread
     - Every program on thread 0 with random backpressure, stall hints and redirect latencies
     - planned
   * - Programs, two threads
     - Pairs of programs in shared mode, including ``hostile_alias`` against each ``vcall`` program
     - planned
   * - Random traffic
     - Random redirects of every kind and source, retire at two records per cycle, random
       backpressure and stall hints, both modes, fixed seeds
     - planned
   * - Reset in mid-traffic
     - ``rst_n`` low for a random number of cycles during random traffic, then traffic again
     - planned
   * - First cycle after reset
     - An access on every input in cycle 0: APB read and write, start redirect, mispredict and
       replay redirect (range error), retire record (range error), snoop, pre-computation
       response, ``i_fetch_ready`` and stall hints. Repeated after a reset in mid-traffic
     - planned
   * - Random initial state
     - Verilator random initial values with several seeds. Every control output is known and
       matches the model from the first cycle of reset on
     - planned
   * - Start redirect in any state
     - Start during the reset walk, during a quiesce, with an empty FTQ, and in the same cycle as
       a block-end record of the same thread
     - planned
   * - Two redirects in one cycle
     - Predecode and execute redirects of one thread in every order of (FSN, slot), with one of
       them out of range, with a start, and of different threads
     - planned
   * - FTQ full
     - Each thread filled to its share with every stage busy and the cache stalled, in each mode
     - planned
   * - Replay
     - Replay at a full share, replay of a truncated block, replay in the cycle of an issue
       choice. The tail and the younger blocks are kept and sent again unchanged
     - planned
   * - Mode change under traffic
     - Mode writes with unissued blocks, queued updates and redirects, under a cycle watchdog
     - planned
   * - Straddle and quiesce
     - A fall-through block whose last halfword starts a 4-byte instruction, followed at once by
       a mode change. The quiesce must end under the watchdog
     - planned
   * - Bimodal isolation
     - Tenant A trains a counter on thread 0, a start redirect switches to tenant B, whose branch
       at the same index must predict from ``2'b10``
     - planned
   * - Registers
     - Every field, reset values, strobes, write-one-to-clear, freeze and clear, every PSLVERR case
     - planned
   * - Thread 1 in single-thread mode
     - Every thread 1 input is dropped and counted
     - planned
   * - FTQ unit testbench
     - ``dv/unit/ftq`` drives the FTQ alone with random writes, issue grants, redirects and
       retire, against its own C++ model of the FTQ rules
     - planned

Tests for the parts that are not built are added with each part: TAGE and history repair after
every redirect kind, return stacks with deep and repeated calls and a mispredict pending across
them, the return-stack context check, a redirect with chains in flight and with O after the
redirecting slot, a pre-computation that completes after its jalr was fetched, FSN wraparound
over several laps, a context change and a flush with chains in flight, a list test in which a
self-link result never predicts the current instance, the device-address "no translation" case,
and partitioned mode with a hostile thread 1.

Cover points
------------

==============  ========================================================================
Unit            Cover point
==============  ========================================================================
s0              L0 hit taken, L0 hit not taken, L0 miss
s2              Override with each differing field of the prediction
s2              Block end by taken branch, second not-taken conditional, fall-through
s2              Every end type, and a 4-byte branch at slot 15
FTQ             Redirect of each kind and source, accepted and out of range
FTQ             Two redirects of one thread in one cycle, each winner
FTQ             Replay rewinding past the presented block
FTQ             Retire of two block ends in one cycle, same and different threads
FTQ             Retire range and order errors
arbiter         FTQ at its share with the cache stalled
arbiter         Contested cycle decided by urgency, stall hint, alternation
training        Write slot for each thread, update queue full
training        BTB allocation, correction, invalidation, filter hit
mode control    Start redirect during a walk and during a quiesce
mode control    Mode change with unissued blocks
registers       PSLVERR for each cause
==============  ========================================================================

Assertions
----------

Each RTL module ends with concurrent assertions on its own rules. These are the invariants that
matter most:

* An FTQ write never lands on an unretired entry, and head, issue and tail stay in order within the
  thread's share.
* A presented fetch request stays unchanged until it is transferred or withdrawn by a squashing
  redirect.
* At most one prediction or write slot is granted per cycle, no slot is granted during a walk,
  and a write slot never coincides with a prediction.
* No predictor RAM is read and written in the same cycle.
* Each thread's credit count equals the number of charged cycles in its window.
* An update queue never overflows, and an entry is written only in its thread's write slot.
* The walker row stays below 2048 and a walk never overlaps another.
* ``o_pready`` is high whenever ``rst_n`` is high, and no port accepts a transfer in reset.

Targets and how they are measured
---------------------------------

============================================================  ==================  ===================================================================
Target                                                        Make target         Measurement
============================================================  ==================  ===================================================================
At least 0.9 fetch blocks per cycle on a taken-branch loop    ``make perf``       ``loop_kernel`` on thread 0 in single-thread mode with the cache always ready. Blocks written per cycle over the steady part of the run
Each ready thread gets at least 45% of fetch slots            ``make perf``       Two-thread mixes in shared mode, including one thread training heavily. Each thread's share of prediction slots in every window while both are ready
Pre-computation cuts indirect mispredictions by a third       not built yet       ``vcall`` programs with ``pce_en`` 1 and 0, ``ind_mispredict`` counters compared
Partitioned thread 0 stream bit-identical                     not built yet       Thread 0 alone, then with ``hostile_alias`` on thread 1, fetch and pre-computation requests with their cycles compared
============================================================  ==================  ===================================================================

Each figure is printed by the make target that measures it.

CI targets
----------

``make lint`` runs Verilator ``-Wall`` and slang on each shipped build. ``make test`` runs the unit
and top-level tests above with assertions on. ``make elab`` reads the whole design with Yosys and
fails on a latch, a combinational loop, or an undriven or multiply driven net. Coverage, formal
proofs and mutants join once every unit runs at the top level.

Status
------

This document is the plan and records no results. The state column gives each test's state when
the plan was written, and no test in it had been run against the RTL then. The README lists what
runs today, with the measured results and the make targets that produce them.
