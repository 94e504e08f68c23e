Chojnice-BPU verification
=========================

Chojnice-BPU is verified at the top level against a transaction-level reference model, cycle by
cycle. The outputs of the design are compared with the model in every cycle, so a fetch request
must match in its payload and in its transfer cycle. Expected values come from the reference
model, which was written from the specification without reading the RTL. Where the
RTL and the model disagree, the specification decides which one is fixed. The program tests also
take the committed path from Spike, and the trace library is checked against objdump.

Five units have a testbench of their own: the FTQ, the history unit, the return stacks, the
correspondence unit and the main BTB. The squash, replay, repair, retire and sequence-number rules
of the first four are the easiest to get wrong and the hardest to reach from the top, and an error
in them shows at the ports only much later. Each unit testbench drives the unit alone from C++ on
Verilator. The FTQ, history, return-stack and correspondence testbenches check their unit against
a scoreboard of their own, written from the specification independently of the reference model.
The BTB testbench compares its unit with the reference model's BTB response. The RAM wrappers,
the priority encoder and the trace library have small unit tests.

The five unit testbenches share one runner (``dv/unit/common/tb_main.h``). You run a testbench
binary with ``+test=NAME``, ``+seed=N`` (1 by default) and ``+cycles=N``, which replaces the
test's own cycle watchdog, and Verilator's ``+verilator+`` arguments pass through. An unknown test
or an option that is not a number prints the usage and the test names and exits with status 2.
The runner fails the test on any assertion of the design, prints the testbench's figures and
ends with a ``PASS`` or ``FAIL`` line.

Reference model
---------------

The model lives in ``dv/model`` and is written in C++. You step it once per clock with the input
values of that cycle (``PortsIn`` in ``chj_ports.h``), and it returns the outputs it expects in that
cycle. Like the block, it holds the redirect, retire and snoop inputs in a register that reset
clears, so its units see each of them in the cycle after the one in which you present it. The other
inputs go to the units in the cycle in which you present them, and the units act on them by the
cycle rules of the architecture document (the slot choices, for example, read the stall hints of the
cycle before). Inside, it keeps one object per unit of the architecture document (mode control,
arbiter, pipeline, L0 BTB, main BTB, bimodal table, TAGE tagged tables, ITTAGE, histories, return
stacks, FTQ, training and registers) and steps them in the order of the cycle rules. The dependence
predictor, the pre-computation engine and the correspondence unit are modelled in
``chj_dep_pred.cpp``, ``chj_pce.cpp`` and ``chj_corr.cpp``, so every pre-computation request, its
cycle and every target that a result supplies are compared with the design as well. Besides the
outputs, the model logs an event for each action (block predicted, redirect accepted or dropped,
record dropped and why, training write, walk started) and lets a test read its tables, epochs and
counters.

``make test-model`` builds and runs the model's own self-tests (``dv/model/test_model.cpp``, and
``dv/model/test_precompute.cpp`` for the pre-computation path). The first
drives the model alone through directed cases and checks its outputs, events and state against
values worked out by hand from the specification. Where a case names the cycle of a redirect,
record or snoop, the test presents it one cycle earlier:

* reset, the initialization walk and a fall-through stream, with the first block written into
  the FTQ in cycle 2050 and presented in cycle 2052,
* the input registers: a start, a mispredict, a block-end record and a snoop presented in the
  last reset cycle are discarded, a start presented in cycle 2045 is fetched from cycle 2052 and
  one presented in 2046 from 2053, and a mispredict, a block-end record and a snoop change the
  tail, the head and the ``snoops_dropped`` counter only in the cycle after they are presented,
* two redirects of one thread in one cycle,
* a start redirect during a mode change,
* mispredict and replay redirects,
* BTB allocation and a taken loop on L0 hits,
* the s2 walk over BTB hits and bimodal counters,
* L0 replacement,
* update queue overflow,
* stall-aware and credit arbitration,
* errors and registers,
* a mode change and shared mode,
* two blocks in flight that allocate in one BTB set from the same empty summary, where the
  second takes way 1 because the filter names way 0,
* a filter entry of thread 0 that keeps thread 1's allocation on lane 1 of the same cycle off
  way 0 in shared mode,
* TAGE allocation, the use-alternate counter and a provider hit, and ITTAGE allocation and a hit,
* the s2 target priority and the table hashes,
* a call and its return, a repair with a call at k and the context of its push, a start that
  restores the head return-stack checkpoint and clears the histories, and return-stack overflow
  and underflow,
* history clears: an execute mispredict with another ASID (the return stack still takes the
  checkpoint and the call at k) or another privilege, the clear marks that the blocks in flight
  take in the cycle after a clear and later blocks lack, a predecode and an execute mispredict at
  a marked block, also one of the thread's own context, a mispredict accepted in the cycle of a
  clear at a block that had no mark before, an ASID that misses the map and reuses the current
  context ID, and a start after more than 512 history bits, which leaves every buffer bit at 0.
  A mispredict at an unmarked block in the thread's own context and a replay with another
  privilege and ASID do not clear,
* a mispredict below a pending replay,
* the APB wait state,
* two-cycle write slots held near the guarantee of one thread and of both threads,
* FLUSH kind 1 in the reset walk, kind 2 in single-thread mode, kind 3 by privilege, refused
  commands and a kind 1 behind a selective walk,
* the ninth ASID that reuses a context ID, a replay whose ASID is not mapped, which takes no
  context ID, and a reuse during a reuse walk, which restarts it and replaces its queue clear,
* a reuse under quiesce, whose walk the drain waits for, and reuses in the drain cycle and
  during the clean walk, which walk nothing,
* 256 reuses three cycles apart, which restart one walk and step the epoch once,
* partitioned slots, fetch port and two-cycle writes, selective walks in shared mode, and thread
  0's partitioned stream beside a FLUSH of thread 1.

The second runs thread 0 through a virtual-dispatch loop for the chain, abort, wait, lookahead,
wraparound and walk cases, and for "no translation", unknown tags, ``pce_en`` cleared, a mode change,
partitioned mode and an execute mispredict whose ninth ASID reuses the thread's own context ID
(a context change that aborts every chain in its own cycle) with chains in flight. For the dependence table's cycle rules it holds thread
0's blocks in flight and drives the snoops and responses by hand, cycle by cycle:

* two chains of one launch on the shared port. Chain 0 is granted in L+1 and decides on its link
  at the end of L+2. Chain 1 is granted in L+2, because chain 0 no longer asks for the port, and
  decides at the end of L+3. The requests are presented in L+2, L+3 and L+5,
* two equal learning requests of one cycle. The first allocates the link at conf 1 and the
  second raises the same way to conf 2 in the next cycle. A launch read addressed in the cycle of
  the second grant does not launch, and one addressed in the cycle after it does,
* a consumer looked up in its producer's P2, which is filtered in the next cycle by the flags of
  the producer's launch read, and the same consumer on lane 1 beside its producer, which is
  filtered in the producer's P2 with its launch data,
* a link saturated by learning granted after the producer's P1, which is missing from the
  producer's flags, so a request against it is not filtered,
* a chain whose value returns while urgent learning holds the port. Flood loads on both lanes
  fill the learning queue from the cycle f, so the chain launched in f+6 holds its value from
  f+10, is granted the port in f+14 when the queue is down to 3, decides at the end of f+15 and
  presents its step load in f+17,
* a chain aborted by a mispredict in the cycle of its grant, whose read is dropped, and the
  chain launched into its entry in the next cycle, which keeps wanting its own read,
* partitioned mode, with thread 0's grants only in even cycles and each decision in the odd
  cycle after its grant.

The wraparound case stops retiring at block 0xFFBF, so the full queue parks the tail at 0xFFFF.
The first cycle that starts with the tail there must invalidate the PBT results and POT instances
of quarter 0 and abort the waiting chain of quarter 0 before block 0xFFFF is written, and the
scrubs that repeat while the tail stays must count no second abort.

After every repair the model also compares its repaired history and return stack with a replay
of what the surviving blocks contributed since the restored checkpoint
(``dv/model/chj_repair_check.h``), so every top-level and program test checks that each redirect
restores them exactly. The check decides on its own which redirects clear the histories, from the
redirect, the thread's context and marks of its own on the blocks in flight at each clear, and
after each clear it requires the whole buffer, the pointer, the path history and the folds to be
0.

Top-level harness
-----------------

The harness (``dv/harness``) is C++ on Verilator. ``chj_harness.cpp`` runs one test. It builds the
design through ``chj_dut`` (a wrapper around the Verilated ``chj_bpu_top``, with an optional FST
waveform), the reference model and one stimulus source. In every cycle it takes the inputs from
the stimulus, applies them to the design and to the model and compares these outputs:

* ``o_fetch_valid``, and the whole fetch payload while it is valid,
* ``o_pcl_req_valid``, and the pre-computation request while it is valid,
* ``o_pready``, ``o_pslverr`` and ``o_prdata`` in every cycle, because all three come from
  flops and are 0 outside the completing cycle of an access.

Every APB master of the harness (random stimulus, directed scenarios, core model) holds an
access until ``o_pready`` completes it, so each transfer takes a setup cycle, the wait state and
the completing cycle. The core model fails the test when three access cycles of a transfer pass
without ``o_pready``. The random stimulus and the directed scenarios wait for it without a limit of
their own, and the comparison of ``o_pready`` with the model in every cycle catches a missing or
late completion.

Beside the comparison, a port checker follows each thread from the ports alone. It fails the test
when a thread transfers a block out of FSN order, when a new block does not start where the previous
block or the last redirect leads, when a block sent again after a replay differs from the stored
block (with the replay start slot applied to the first one), when a presented request changes before
its transfer, when a squashed request is followed by another of its thread, when a request length
fits no end, or when a block retires before it was sent again after a replay. It also fails a run in
which a redirect or retire record names a block that may be in flight but was never transferred,
because it cannot decide that case. The checker applies a redirect or a retire record in the cycle
after the one in which it is driven, so a transfer in either cycle is of the request that the
redirect squashes. This is the outside check that the FTQ loses, duplicates and reorders no block.
In partitioned mode the checker holds one presented request per thread and compares it in the
thread's next own cycle. It fails a request shown in a cycle of the other thread, and a request that
follows a squash of its thread in the other thread's cycle. The mode of a cycle is not visible at
the ports, so the checker takes it from the reference model.

The rule that a pre-computation is used only when its FSN matches the most recent launching
instance, or the one before it for a lookahead result, has no check of its own at the ports.
``o_fetch_next_pc`` does not show whether a target came from a pre-computation, the BTB or
ITTAGE, and a pre-computation request carries its chain's tag and address but not the FSN of the
load that launched the chain, so the ports cannot tie a used target to an instance. The harness
compares every next PC and every request with the model, which applies the rule, the
correspondence testbench checks the rule against its own scoreboard, and ``selflink_list`` checks
every result that the model writes or uses against the list that the test walks.

Two more checks run in every top-level and program test:

* The stall hint check follows the fetch port alone. A request that is first presented in cycle d
  (nothing or another request was shown in d-1, or the request of d-1 was transferred, compared
  with the thread's own previous cycle d-2 in partitioned mode) was chosen in d-1, so its thread's
  stall hint must have been low in d-2. A hint presented while ``rst_n`` is low counts as low.
* The credit floor check takes the slot charges and the wants of each cycle from the reference
  model. Every window of 32 cycles in which a thread wants a slot in every cycle must charge it at
  least 15 of them. A cycle charged to the thread counts as wanted, because the second cycle of
  its own two-cycle slot serves it without a request. The harness prints the number of such
  windows, those at exactly 15, and the lowest charge of each thread at the end of the run.

Each test has a cycle watchdog. A test that has not finished its work by then fails, and so does
a stimulus that finds a state it cannot explain. On a failure the harness prints the cycle, the
port, the expected and the seen value, and the inputs of the last eight cycles, and the run ends
with a line that begins with ``FAIL``. ``--trace FILE`` records a waveform next to the harness.
``--stream FILE`` writes thread 0's stream: every fetch transfer and every pre-computation
transfer of thread 0 with its payload, from the first cycle that a STATUS read of the core model
shows in partitioned mode to the retire that finishes thread 0's program, with cycles counted from
that first cycle. A run that never reaches partitioned mode or never finishes thread 0 fails.
``make harness-model-test`` runs the same test list against the model alone, without the design,
which checks the stimulus and the port checker.

``--cover NAME=MIN,...`` makes sure that a run reaches the pre-computation cases it was written
for. A watch (``chj_pce_watch.cpp``) follows the model around each step, prints one ``cover:``
line at the end, and fails the run when a count stays below its minimum:

=======================  =========================================================================
Count                    Counted when
=======================  =========================================================================
``wait``                 A block waits in s2 (``pce_wait``)
``wait_empty``           A wait whose chains all complete, end or are aborted in its squash cycle c,
                         so that its mask is empty. The watch also fails the run when the thread still
                         waits after c+1
``dep_alias``            In partitioned mode, a launch read meets a link of the same context whose
                         producer tag differs from the load's only in the hash bit that the set gives
                         up (bit 5)
``stride_alias``         In partitioned mode, a launching load's stride entry holds the tag that
                         differs only in hash bit 4
``pbt_alias``            In partitioned mode, a block that ends in a jalr is sent while its PBT entry
                         holds the tag that differs only in hash bit 4
``learn_requests``       A learning request of the model, also split into ``learn_pushed``,
                         ``learn_filtered`` and ``learn_dropped``
``lane1_filtered``       A filtered lane 1 request whose producer is lane 0's load of the same P1, so
                         its flags came from that load's launch data
``read_*``               An APB read of ``snoops_dropped``, ``learn_dropped``, ``launch_dropped`` or
                         ``learn_filtered`` returns a value other than 0 (which the comparison
                         checks against the model)
=======================  =========================================================================

The alias counts are the cases in which a tag without that bit would have hit. In the program
tests a core option ``cover_NAME=MIN`` is handed to the harness as ``--cover``, and a random test
can name its minimums with its knobs.

The stimulus comes from one of four sources.

Random stimulus (``chj_random_stim``)
  A synthetic core. It starts thread 0 with a start redirect, switches to shared mode and starts
  thread 1 where the test asks for it, and accepts fetch requests with random backpressure and
  stall hints. For each transferred block it sends branch records at random slots, each static
  location with a fixed branch type, and a block-end record, up to two records per cycle. The
  knobs of each named test add mispredicts on both ports, replays and starts, redirects out of
  range, two redirects of one thread and redirects of both threads in one cycle, context changes,
  out-of-order and out-of-range retire records, thread 1 inputs in single-thread mode, retire
  bursts of two block ends per cycle, APB traffic with every error case, mode changes, a replay
  at a full share with the cache stalled, starts during the walk, during a quiesce and with a
  block-end record, resets in mid-traffic and random initial state. Mode changes can go through
  all six transitions between the three modes in turn, thread 1 runs in shared and partitioned
  mode, and FLUSH commands of kinds 1 to 4 go to both threads in every mode, with reserved kinds,
  privilege 2 and unmapped ASIDs among them. The model decides whether each is accepted, and the
  harness compares PSLVERR. Load sites teach the
  dependence predictor load-to-load links: a producer snoop whose value is an object address and,
  a few cycles later, a consumer snoop that loads from that address, both at an in-flight block
  that was transferred and whose slot range holds the load (now and then at an FSN out of flight,
  or with a size other than a doubleword). Flood loads, each at a PC drawn from 512 and chasing
  the last one of its thread, ask to learn links that the table does not hold, so that learning
  requests are dropped at a full queue. A responder stands for the load pipeline. It answers
  every transferred request once, after a latency with random jitter (so responses come back out
  of order), with data that points at another object or with "no translation", holds
  ``i_pcl_req_ready`` low at random and for stretches of hundreds of cycles, sends responses with
  tags that are not outstanding (8 to 15 included), and fails the test when a tag is sent while it
  is outstanding. Requests of before a reset are answered while the reset lasts or never. A reset
  also abandons the open APB access, the rest of a register script, a FLUSH command and a snoop
  window, and the register sweep starts again from the reset values. In
  every random test but ``smoke``, ``registers``, ``registers_reset``, ``learn_counters`` and
  ``chain_scrub`` it drives every input in the first cycle after each reset (a start redirect, a
  predecode redirect and two retire records that are out of range, snoops, a pre-computation
  response, ``i_fetch_ready`` and stall hints) and a replay in the second. ``registers_reset``
  drives only an APB access in that cycle.

Directed scenarios (``chj_directed_stim``)
  Scripted cases for rows of the design review. Each scenario runs a small program of 4-byte
  instructions per thread, checks the payload of chosen fetch transfers against the block that
  the specification gives for that program, reads counters, ERR and STATUS through the APB, and
  where a case is not visible at the ports, checks the reference model's own state (its epochs,
  bimodal rows and BTB entries) as a second check. The harness compares the design with the model
  throughout. The flush and context-ID scenarios are written as a list of steps: APB writes whose
  PSLVERR the interface document fixes, STATUS reads with the expected ``quiesce``,
  ``mode_pending``, ``flush_busy`` and ``thread_walk`` bits, starts, and expected fetch payloads.
  They also count the model's valid entries of a context over the L0, BTB, bimodal, TAGE and
  ITTAGE tables and both return stacks. The history isolation scenarios
  (``chj_directed_history.h``, compiled with the others) switch thread 0 between two tenants and
  compare the second tenant's first predictions over runs in which the first tenant left
  different histories.

Closure tests (``chj_directed_cov``)
  Tests written for coverage points and bins that the other tests miss. ``chain_scrub`` runs
  thread 0 for 66,000 blocks with load sites that launch chains while ``i_pcl_req_ready`` stays
  low, so the first chains never send their loads and live until the FSN wraparound scrub aborts
  them without any redirect. ``btb_type7`` runs the random stimulus and retires half of the taken
  jumps inside blocks with the reserved branch type 7, which training stores in the BTB, so that
  the s2 walk meets type-7 hits and skips them.

Core model (``chj_core_model``)
  Replays RISC-V programs. It is described under program tests.

The trace library (``dv/harness/trace``) loads ELF files into a sparse memory image, decodes
RV64GC instructions (length, control-transfer class, target, immediate, loads and stores) and
reads Spike commit logs (``--log-commits``) into the sequence of retired instructions with their
memory accesses.

Program tests
-------------

The programs are kept as source in ``dv/tests/cases``. ``dv/scripts/build_cases.sh``
compiles them with ``gcc-riscv64-unknown-elf`` and picolibc and runs them on Spike with
``--log-commits``. ELF files and logs are built at test time and are never kept in the
repository. ``dv/scripts/setup_tools.sh`` installs the compiler and Spike.

=============================  =================================================================
Program                        Content
=============================  =================================================================
``loop_kernel``                Taken-branch loop kernel for the throughput target
``nested_loops``               Three nested loops with data-dependent branches and exits
``jump_table``                 A switch lowered to a jump table
``recursion``                  Recursion deeper than the return stack
``call_return``                Small calls and returns back to back
``vcall_array_sorted``         Dispatch through function-pointer tables over an array, types sorted
``vcall_array_random``         The same with randomly ordered types
``vcall_array_interleaved``    The same with interleaved types
``vcall_list_sorted``          Dispatch over a linked list, types sorted
``vcall_list_random``          The same with randomly ordered types
``vcall_list_interleaved``     The same with interleaved types
``straddle``                   4-byte jumps that straddle a 32-byte fetch window
``hostile_alias``              Branches that alias in every predictor table
``rvc_jalr_edge``              A compressed indirect call (``c.jalr``) and a compressed return (``c.jr ra``) in the last halfword of a window, and a 4-byte indirect call and return across the window end
``call_leaf_loop``             Tight loops around one-block leaves, so call and return blocks follow each other, then a call whose callee calls a leaf. It leaves ``main`` by a jump, so no return runs only once
``deep_calls``                 Call chains 20 to 70 deep with a data-dependent branch before every call, a leaf call after every return, and one leaf called 40 times after a call
``vcall_array_shuffled``       Dispatch over an array whose object types are drawn again in every round, so no round repeats the last
``vcall_list_shuffled``        The same over a linked list
``vcall_list_long``            ``vcall_list_random`` for 110 rounds, over 65,536 blocks of one thread
``pce_part_alias``             Three dispatch sites 32 and 64 bytes apart over arrays of objects of four types, run alone in turn and then together. The hashes of the second site's loads and call differ from the first site's in bit 4 alone and the third site's loads in bit 5 alone, the bits that the partitioned indices give up
``device_fifo``                Four driver objects hold the address of a device FIFO data register in the last page of RAM, outside the loaded image. The program pushes an entry, then a driver loads the register through its pointer and calls its handler with the value
``list_pairs``                 A linked list walked two nodes a step with a call through the second node of each pair, so each of the two next-pointer loads produces the other's address
=============================  =================================================================

The core model stands for the instruction cache, the core and the load pipeline:

* It starts each thread with a start redirect at the program's entry. For a two-program mix it
  first writes ``CTRL.mode_req`` to shared and waits until STATUS shows shared mode.
* It accepts fetch requests with the test's ready and stall probabilities and checks that each
  block on the committed path starts where the commit log continues. It walks the block along the
  log, completes a straddling instruction from the halfword past the window, and closes a block
  that holds only that skipped halfword.
* Where the log leaves the block's prediction, it holds the instruction and sends a redirect after
  the test's latency: a predecode redirect for a direct jump or a block end on a non-branch, an
  execute redirect of kind mispredict otherwise (with random jitter when the test asks).
* It drops a transfer of a thread in the cycle in which it presents that thread's redirect and
  in the next, in which the redirect acts. The random stimulus and the directed scenarios drop
  such transfers of the blocks that their redirect squashes.
* On the wrong path it reads the requested halfwords from the ELF image and, with ``wrong_pd``,
  predecodes them and sends predecode redirects for the direct jumps it finds there.
* At random points it sends a replay from an unretired instruction of a block on the committed
  path.
* It snoops every load when it executes, 3 to 12 cycles after its block was transferred, with
  the PC, effective address, immediate, size, value and FSN of the commit log, up to two per
  cycle. A load retires only after its snoop. Loads of wrong-path blocks are snooped too, with
  the address formed from the registers of the last retired instruction and the value read from
  the image. A redirect drops the scheduled snoops that it squashes, so no squashed load is
  snooped after the cycle of its redirect, and a replayed block's loads are snooped again when it
  is sent again. ``snoop_at=retire`` snoops at retire instead.
* It retires the replayed log after the test's retire latency, up to two records per cycle, one
  record per control transfer and one block-end record per block. Stores update its memory image
  in retire order.
* It answers pre-computation loads from that image after ``pcl_latency`` plus a random
  ``pcl_jitter`` (responses out of order), holds ``i_pcl_req_ready`` low at random
  (``pcl_ready``) and for stretches (``pcl_stall``, ``pcl_stall_cycles``), sends responses with
  tags that are not outstanding (``pcl_junk``) and answers "no translation" at random
  (``pcl_no_trans``) and for every address outside the image. An address in the device region
  (``device=BASE:SIZE``) is answered "no translation" without any access and counted. With
  ``fifo=ADDR`` it models a device FIFO data register there: each retired store pushes an entry,
  each retired load pops the oldest and must read it, and entries left at the end fail the run.
  It fails the run when a tag is sent while outstanding or a tag of 8 or more is sent.
* With ``mode=part`` (or ``shared``, ``single``) it changes the mode during the reset walk,
  before any start, and starts the threads once STATUS shows the mode. In partitioned mode every
  thread draws its random numbers from a stream of its own, the same count in every cycle, and the
  owner of a cycle takes the cache handshake (``i_fetch_ready``), the pre-computation ready and
  the response port from its own draws. Responses to a thread's tags come only in its own cycles,
  responses with tags that are not outstanding only in thread 1's cycles with tag bit 2 set, and
  thread 0 goes first on the redirect, retire and snoop lanes. Thread 0's inputs therefore never
  depend on thread 1, which the isolation target needs.
* ``t1_flush=P`` sends a FLUSH of kind 2, 3 or 4 for thread 1 with chance P per cycle (now and then
  with privilege 2 or an unmapped ASID, and refused while thread 1 walks), and ``t1_switch=P``
  with ``t1_asids=N`` switches thread 1 to the next of N ASIDs with a start redirect at a block
  boundary of its retire stream, so that more than eight ASIDs reuse context IDs. The training
  counters of thread 1 are then left out of the final check, because its records train nothing
  during walks.
* ``walk_share=1`` reads thread 0's ``pred_slots`` and ``write_stolen`` over APB at both ends of
  windows of ``walk_share_cycles`` cycles inside each walk of thread 1 (a STATUS read of
  ``thread_walk`` at the end confirms the walk still runs), while thread 0 still runs its program.
  It fails the run when the lowest share is below 45% or no window was measured.
* It can write the pre-computation fields of CTRL (``pce_en``, ``lookahead_en``,
  ``conf_threshold``, ``wait_limit``) before the start.
* At the end it reads the redirect, retire and mispredict counters of each thread and compares
  them with its own counts from the replayed stream, and checks that ``errors``,
  ``inputs_dropped`` and the input error flags in ERR read 0. It also reads and prints the
  pre-computation counters 13 to 20, 26 and 28 to 39 of each thread (so the learning and launch
  drops are read after every dispatch program), and ``min_NAME=N`` fails the run when a counter's
  sum over both threads is below N, for the counters 13 to 20, 26 and 28 to 31
  (``min_device=N`` does the same for requests to the device region).
* With ``ret_clean=N`` it reads ``ret_mispredict`` of each thread once every thread has retired N
  instructions, and fails the run when the counter reads more at the end.
* With ``perf=mispredicts`` it prints the final counters 7 to 12 of each thread as one ``perf:``
  line: retired and mispredicted conditional branches, jalr and indirect calls, and returns. A
  second line splits ``ind_mispredict`` by the eight causes (counters 32 to 39) and ends with
  ``FAIL`` when they do not add up to it, and a third gives ``learn_filtered``, ``learn_dropped``,
  ``launch_dropped`` and ``snoops_dropped``.

Measured targets
----------------

``make perf`` runs the lines of ``dv/tests/perf_tests.txt`` through the core model, which prints
one ``perf:`` line per figure and fails the run when a figure misses its target, and then the
pre-computation comparison below (``dv/scripts/run_pce_perf.sh``).

============================================  ====================================  ===================================================================================
Target                                        Run                                   Measurement
============================================  ====================================  ===================================================================================
At least 0.9 fetch blocks per cycle           ``perf_loop_kernel``                  ``loop_kernel`` on thread 0 in single-thread mode, cache always ready. Committed-path blocks transferred per cycle over the steady part of the run (the first and last 100 blocks left out)
Each ready thread gets at least 45% of slots  ``perf_share_loop_hostile``           ``loop_kernel`` with ``hostile_alias`` (a thread that trains heavily) in shared mode. Each thread's prediction slots plus its write slots (``pred_slots`` + ``write_stolen``), divided by the cycles between two counter reads in the steady part
Mispredictions per program (no target)        ``perf_mispredicts_*``                Each program alone with the cache always ready. ``cond_mispredict``, ``ind_mispredict`` and ``ret_mispredict`` with ``retired_cond``, ``retired_ind`` and ``retired_ret`` (counters 10 to 12 and 7 to 9) read over APB at the end
Pre-computation cuts indirect mispredictions  ``run_pce_perf.sh``                   ``vcall_array_random``, ``vcall_list_random``, ``vcall_array_shuffled`` and ``vcall_list_shuffled`` alone, cache always ready, once with ``pce_en=0`` and once with ``pce_en=1`` in the same build. ``ind_mispredict`` side by side with the cut in percent, per program and summed. The run fails when the summed cut is below a third, compared in whole counts (three times the drop at least the count with ``pce_en=0``)
Returns unchanged by pre-computation          ``run_pce_perf.sh``                   Every ``vcall_*`` program alone, cache always ready, with ``pce_en=0`` and ``pce_en=1``. ``ret_mispredict`` side by side per program
Partitioned thread 0 stream bit-identical     ``make isolation``                    Each set of ``dv/tests/isolation_tests.txt`` runs one thread 0 program in partitioned mode with thread 1 idle, then with thread 1 running ``hostile_alias``, dispatch programs with chains, ``jump_table`` or ``loop_kernel``, with FLUSH kinds 2 to 4 and switches through more than eight ASIDs on thread 1. Each run writes thread 0's stream (``--stream``), which must equal the set's reference byte for byte
============================================  ====================================  ===================================================================================

``run_pce_perf.sh`` first prints one row per program and ``pce_en`` value: ``ind_mispredict``,
its eight causes (counters 32 to 39), the learning requests, those filtered (``learn_filtered``)
and those dropped (``learn_dropped``), and the dropped share of the requests. The number of
learning requests has no counter, so it is counted on the model by the cover watch, and the
filtered and dropped counts are the APB reads, which the harness compares with the model. Then it
prints the cut per program and over the four programs together. A run in which the causes do not
add up to ``ind_mispredict``, or a line is missing, fails, and so does a program that drops more
than 1% of its learning requests with either value of ``pce_en``.

The script then prints ``ret_mispredict`` of every dispatch program (the nine ``vcall_*``
programs) with ``pce_en=0`` and ``pce_en=1``. Pre-computation changes no return prediction
directly, but its results change which blocks are in flight together, and so the BTB training
that the returns depend on. The run fails when, in any of these programs, ``pce_en=1`` mispredicts
more than 10 returns above ``pce_en=0``. You can name other programs with ``PCE_RET_PROGRAMS``
and ``PCE_PERF_PROGRAMS``.

``make isolation`` (``dv/scripts/run_isolation.sh``) checks the partitioned-mode target. A line
whose name begins with ``reference`` starts a set and runs its thread 0 program with thread 1 idle.
The list holds two sets, ``reference`` with six runs beside it and ``reference_shuffled`` with two.
Every other line of the set runs the same thread 0 program with the same seed and the same thread 0
options (the script refuses a line whose thread 0 part differs) and adds a thread 1 program and its
disturbances. The comparison starts in partitioned mode, as the architecture document requires, and
the mode change to partitioned mode is made during the reset walk before either thread starts, so
that the state at the start of partitioned mode is the same in every run. The core model answers
thread 0 independently of thread 1 as described under program tests, and every APB write other than
thread 1's FLUSH commands is the same in every run. The script prints one line per run and ends with
``isolation: PASS`` or ``isolation: FAIL`` and the number of thread 0 requests compared. Each run
also compares the design with the model in every cycle, so a run that fails that comparison fails
the target too. ``make isolation-model`` runs the same sets against the model alone. ``make perf``
runs ``make isolation`` after the other measured targets.

``make perf`` was run on the release commit ``97955b0`` and on commit ``b622090``. Both runs met
every target and printed the same figures, which the README gives under measured results.

Tests
-----

Every test runs with assertions on, and every random choice comes from a fixed seed, so the same
command reproduces a failure. The top-level lines give a test name, a seed and
the cycle watchdog. The program, performance and isolation lines give a name, the programs (``a+b``
is a two-thread mix, in shared mode unless the core options set another mode), the core options,
the seed and the watchdog.

Unit tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What it covers
     - Where
   * - ``prio_enc_8``, ``prio_enc_5``
     - ``chj_prio_enc`` at widths 8 and 5 on every request pattern against a scan for the lowest
       request
     - ``make test-prims``, ``dv/unit/prims``
   * - ``ram_1r1w_*``, ``ram_1p_*``
     - ``chj_ram_1r1w`` and ``chj_ram_1p`` against an array model, behavioural and mapped to
       ASAP7 macros (with behavioural macro models) at several depths and widths. A read in the
       cycle of a write to its address returns the old data, and the output after a cycle
       without a read carries a poison value
     - ``make test-prims``
   * - ``test_decode``
     - The trace library's decoder against objdump on every instruction form and on the test
       programs
     - ``make test-trace``, ``dv/unit/trace``
   * - ``test_commit_log``
     - Each program's commit log replayed against an architectural register file and memory, so
       every address, value and next PC follows from the decoder, and each program does what its
       name says
     - ``make test-trace``
   * - Model self-test
     - The reference model alone, as listed above
     - ``make test-model``

FTQ testbench
~~~~~~~~~~~~~

``dv/unit/ftq`` drives ``chj_ftq`` alone from C++ (``tb_ftq.sv``, ``tb_ftq.cpp``) against its own
scoreboard model of the FTQ rules (``ftq_model.h``). The testbench writes blocks as s2 would, and
drives issue, redirects, retire and modes. The scoreboard also predicts ``o_repair`` of both threads,
with the clear bit from its own clear mark of every block, and the ``ras_push`` flag of every
training record, and compares them in every cycle. Like the pipeline, the testbench writes no block
of a thread in the cycle of its mispredict or start and in the next. Each test also
fails when one of its cover points is not reached. ``make test-ftq`` runs every test on its seed
(``dv/unit/ftq/run_tests.sh``). The testbench drives retire records into the FTQ without the port
register of the top, in the cycle after their block's transfer at the earliest, and its ``corners``
test also retires blocks that were never sent, which the interface does not allow but the FTQ still
handles. It therefore builds ``chj_ftq`` with ``CHJ_FTQ_FREE_RETIRE`` defined, which leaves out
``a_retire_after_fetch``, and that assertion is checked in the top-level tests only.

.. list-table::
   :header-rows: 1
   :widths: 26 60 14

   * - Test
     - What it covers
     - Seed
   * - ``basic``
     - Traffic in single-thread and shared mode
     - 1
   * - ``full_and_empty``
     - Each share filled and held full for 40 cycles, with the cache ready or stalled, in both
       modes, then drained
     - 2
   * - ``squash``
     - Mispredicts of both sources at the head, at the presented block and elsewhere, withdrawn
       requests, cancelled choices, losing redirects and truncated blocks sent
     - 3
   * - ``replay``
     - Replays in both modes, and replays of the head block at a full share with the cache stalled
     - 4
   * - ``start_any_state``
     - Start in the first cycle after reset, with an empty FTQ, with a full FTQ and the cache
       stalled, with a block-end record (and a losing predecode redirect) in the same cycle, and
       at random
     - 5
   * - ``two_retires_two_redirects``
     - Shared mode with both retire lanes and redirects of both threads in one cycle
     - 6
   * - ``mode_switch``
     - Twelve mode changes with traffic in between
     - 7
   * - ``errors``
     - Range and order errors, thread 1 inputs in single-thread mode, two redirects with one out
       of range, and a redirect at a block freed in the same cycle
     - 8
   * - ``reset_mid``
     - Resets in mid-traffic, each followed by an access on every input in the first cycle
     - 9
   * - ``random_init``
     - Verilator random initial state, then reset and traffic in both modes
     - 10, 11, 12
   * - ``corners``
     - A replay of a block not yet sent, a mispredict after a pending replay, a block chosen
       in the cycle of its truncation, a block chosen in the next cycle (while the truncated end
       is written into its array), a start over an out-of-range predecode redirect, retire of
       blocks never sent, and four dropped inputs in one cycle, each with a cover point. A
       mispredict at (f, k) below a pending replay (f, k') from both sources: with issue at f,
       also when the arbiter chooses f in the same cycle (the choice is cancelled, nothing is
       presented, f is never presented again), and with issue before f (f is skipped when issue
       reaches it, or sent from j after a later replay at (f, j)). Replays at or after a pending
       replay, which leave it in force
     - 14
   * - ``repair``
     - Start redirects beside one and two block-end records of their thread (the repair restores
       the block that is head after them, or nothing when they free every block, also with the
       restored block past a multiple of 32), mispredicts that truncate a call block to another
       end type and another block to a call (repair, then the push flag of its block end), and
       redirects of both threads in one cycle with and without block ends. History clears: an
       execute context change, then mispredicts at the blocks that it marked in the cycle that
       presents its clear and in the next, beside an unmarked mispredict of the other thread, a
       block written after the clear that restores, and a marked block that clears again
     - 15
   * - ``soak``
     - 800,000 cycles of changing traffic, mode changes and resets, until both threads have
       wrapped their FSN counters, with the corner stimulus of ``corners`` switched in at random
     - 13

History testbench
~~~~~~~~~~~~~~~~~

``dv/unit/hist`` drives ``chj_hist`` alone (``tb_hist.sv``, ``tb_hist.cpp``) against its own
scoreboard (``hist_model.h``), which keeps the 512-bit buffer, the pointer, the path history and the
folds of each thread by the rules of "Histories and repair". The testbench models the prediction
stages around the unit: one s0 update per cycle, overrides in s2 with the block's s0 checkpoint, the
s0 block of an overriding thread sent beside its override (the override must win, and the block does
not enter s1), an FTQ list of written blocks with their checkpoints, retire from its head, and
mispredict and start repairs in the cycle after their redirect, with the recovering thread kept out
of s0. Every start clears, a share of the mispredicts clears as a context change would, and a
mispredict at a block written before the thread's last clear always clears, as its clear mark
requires. Predictions and checkpoints take only the shapes that the s2 walk can form (two conditionals
end the block at the second). Every input that is not valid carries random bits. In every cycle
``o_hist`` of both threads is compared with the scoreboard, and the three folds (index and two tags)
of each of the six tables are compared with folds computed from scratch over the scoreboard's
buffer. The scoreboard's own folds are checked against the same computation, so a stimulus that
broke the buffer bound would fail too. Each test fails when one of its cover points is not reached.
``make test-hist`` runs every line of ``dv/unit/hist/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 60 14

   * - Test
     - What it covers
     - Seed
   * - ``fold_stream``
     - s0 updates alone, thread 0 and then both threads, until the pointer has wrapped
     - 1
   * - ``override``
     - Overrides of both threads at a high rate, and the s0 update of a thread beside its own
       override
     - 2
   * - ``repair``
     - Dense mispredicts of every branch type at every slot of in-flight blocks, conditionals
       below and at or above k, repairs of both threads in one cycle, and an s0 update or an
       override of one thread beside a repair of the other
     - 3
   * - ``start``
     - Starts with a block in flight and with nothing in flight, each clearing the histories
     - 4
   * - ``path_repair``
     - Design-review row 5: taken redirects at k with a jalr, a jal, an indirect call, a return, a
       call and a conditional. The path history after the repair is also checked against the
       checkpoint shifted by two with ``k[1:0] ^ new_pc[1:0]``
     - 5
   * - ``two_threads``
     - Redirects of both threads in one cycle at a high rate
     - 6
   * - ``reset_mid``
     - Five resets in mid-traffic, the state all zero after each
     - 7
   * - ``random_init``
     - Verilator random initial state, then reset and traffic
     - 8, 9
   * - ``soak``
     - 300,000 cycles in six phases of changing rates with a reset in between, the first three
       without context changes
     - 10
   * - ``clear``
     - Clears by starts and by mispredicts of both threads after the buffer has filled, the state
       all zero after each, then traffic until every window has been refilled, with the folds
       compared with folds from scratch over the cleared buffer, and a mispredict at a block from
       before the clear
     - 11

Return-stack testbench
~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/ras`` drives ``chj_ras`` alone (``tb_ras.sv``, ``tb_ras.cpp``) against its own
scoreboard (``ras_model.h``) of the committed stack, the speculative queue, the bottom and the
live test of "Return stacks". The testbench models s0 to s2 with the live limit (live entries
plus blocks in s1 and s2 at most 30) and the FTQ share, an FTQ list of written blocks with their
return-stack checkpoints, retire records one cycle after acceptance (lane 0 first, block-end
records marked when their block pushed, some conditional records inside blocks, and now and then
a pushed call that retires as a jump), mispredict repairs with a push or a pop at k and the
thread's context register of the repair cycle, starts, context changes and clean walks. The
record fields that the unit does not use carry random bits. In every cycle ``o_ckpt`` and
``o_live`` of both threads are compared with the scoreboard, and ``o_s2_pred`` in every cycle with
an s2 block. The directed tests also check each return against the return address of the program
they run, so a rule of the specification that mispredicts a return of a correct program fails
too. ``make test-ras`` runs every line of ``dv/unit/ras/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 60 14

   * - Test
     - What it covers
     - Seed
   * - ``row2_leaf``
     - Design-review row 2: a call whose push retires while it is the top, a leaf called 40 times
       (and 70 times, past the lap of the queue pointers), then the return, on both threads
     - 1
   * - ``row2_repair``
     - Design-review row 2 with a mispredict pending: block B is written while the call's entry
       is live, the call retires, up to 28 leaf calls follow, and a mispredict at B restores a
       checkpoint whose top is no longer live (with no effect, a call or an indirect call at k)
     - 2
   * - ``back_to_back``
     - Design-review row 4 at the unit: a call block in s2 and its callee's return block in s2 in
       the next cycle, 200 times per thread
     - 3
   * - ``deep_recursion``
     - Recursion 40 deep, three times with different retire timing: the innermost 32 returns are
       predicted, the outer 8 make no prediction
     - 4
   * - ``underflow``
     - Returns on an empty stack, then a call and its return
     - 5
   * - ``overflow``
     - Calls that do not retire until the live limit stops prediction, then 32 returns
     - 6
   * - ``walk``
     - A clean walk with both committed stacks in use, returns after it make no prediction
     - 7
   * - ``context``
     - Returns in another context ID or privilege make no prediction
     - 8
   * - ``random``, ``random_deep``, ``random_walks``
     - Random calls, returns and redirects on both threads, call-heavy and return-heavy phases, a
       phase at the live limit, and clean walks between phases
     - 9, 10, 11
   * - ``reset_mid``, ``random_init``, ``soak``
     - Resets in mid-traffic, random initial state, and 320,000 cycles of changing traffic
     - 12, 13, 14

Main BTB testbench
~~~~~~~~~~~~~~~~~~

``dv/unit/btb`` drives ``chj_btb`` alone (``tb_btb.sv``, ``tb_btb.cpp``) with row writes and
lookups and compares every response with the model's BTB response (``Btb::Respond`` of
``dv/model/chj_tables.cpp``) on a shadow copy of the rows that the testbench wrote. The jalr
candidate is taken from the model's sorted hits. Each test first writes every set of its lookup
keys, so a random initial array is never read. Written entries mostly carry the key's tag and
context, and slots are drawn from a small range where duplicates are wanted. In a cycle after a
lookup every field of ``o_resp`` is compared, and in any other cycle no way, position or jalr
candidate may be valid. Each test fails unless it reaches its cover points (one to four kept
hits, a hit dropped behind a lower way of the same slot, a jalr candidate, bank changes, resets).
The walks are not driven, so the bank select of a walk read is covered only at the top level and
by the unit's assertions. ``make test-btb`` runs every line of ``dv/unit/btb/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 60 14

   * - Test
     - What it covers
     - Seed
   * - ``random``
     - Lookups, whole-row and partial writes, start slots at 0 and anywhere
     - 1, 2
   * - ``duplicates``
     - Three slot values, so that hits of one slot in several ways are frequent
     - 3
   * - ``full_sets``
     - Every way valid and mostly hitting, up to four kept hits
     - 4
   * - ``bank_switch``
     - Back-to-back lookups that change bank (set bits 9:8) in nearly every cycle
     - 5
   * - ``idle_gaps``
     - Few lookups, with idle cycles between them
     - 6
   * - ``modes``
     - Keys in single, shared and partitioned mode
     - 7
   * - ``reset_mid``
     - Resets of one to three cycles in mid-traffic, and a lookup in the first cycle after each
     - 8
   * - ``random_init``
     - Verilator random initial state, then reset and traffic
     - 9

Correspondence testbench
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/corr`` drives ``chj_corr`` alone (``tb_corr.sv``, ``tb_corr.cpp``) against its own
scoreboard (``corr_model.h``) of the POT, the PBT, the s2 check, the wait rule and the no-wait
mark, the squashes and the FSN scrub of "Correspondence". The testbench stands for the units
around it. A program of load sites per thread (an O load and its jalr, in one block for a list
walk or in separate blocks for an array walk) feeds s1 requests and s2 pushes through a pipeline
of grants, with filler blocks, blocks that end before their candidate jalr, the share limit and
the recovery cycle. An FTQ list of written blocks gives the head and tail pointers and the
positions of mispredicts, replays and starts, with context changes. Chains are launched a few
cycles after their O block is written, run for a random time, complete (one per cycle) or end
without a result, are aborted by the redirect rules and the scrub, and keep their entry for a
while after an abort. Confidence updates, write slots, CTRL changes and clean walks after a drain
come at random. Selective walks of either thread hold the thread from the cycle after the request
(no grant, no confidence update, every chain aborted, nothing launched), clear the selected POT
and PBT entries in the third cycle after it, and drive their walk steps, which the unit must
ignore. ``i_cycle_tid`` toggles every cycle from 0 after reset, and in partitioned mode grants and
completions go to its thread only. Every input that is not valid carries random bits.

In every cycle the testbench compares ``o_s2_resp`` (usable, used, lookahead, PBT index, target,
the indirect-miss cause with its end slot, and the wait request) for a block that was in s1 in
the previous cycle, and ``o_nowait``,
``o_waiting``, ``o_scrub_valid``, ``o_scrub_quarter`` and every field of ``o_events`` (the three
counted here exactly, all others 0), and, when used is set, ``o_s2_targets`` at the winning kind
against the used target. The wait request is not compared in a cycle with a redirect
of the block's thread, because the pipe decides the wait of a squashed block. The scoreboard
also gives every O instance an identity that the design never sees, and fails when a usable
result names another instance than the list entry it matched, so a false match after the FSN
wraps fails even where design and scoreboard agree. Each test fails when one of its cover points
is not reached. ``make test-corr`` runs every line of ``dv/unit/corr/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 60 14

   * - Test
     - What it covers
     - Seed
   * - ``basic``
     - Both threads, simple and lookahead results, the own push of an O before the jalr, results
       that are usable but not confident
     - 1
   * - ``forward``
     - One block per cycle with results completing one cycle before their check, so the check
       must see last cycle's completion and last cycle's POT push
     - 2
   * - ``lookahead``
     - List walks with lookahead chains, both results usable (simple wins), ``lookahead_en``
       toggled
     - 3
   * - ``threshold``
     - Confidence training both ways with saturation, every threshold, ``pce_en`` toggled, a
       completion that resets an entry beside a confidence update of it
     - 4
   * - ``wait``
     - Slow chains: waits that end by a chain of the mask, by ``wait_limit`` and by a redirect,
       the mark on the next block (which never waits), a grant beside the wait
     - 5
   * - ``squash``
     - Mispredicts, replays and starts with live results, instances and chains
     - 6
   * - ``evict``
     - More O loads than POT entries, so allocation takes the round-robin pointer, and an
       allocation beside a push of the same entry
     - 7
   * - ``wrap``
     - Thread 0 past two laps of its FSN. Results stay usable across quarter boundaries and a
       lookahead match crosses the wrap. One site is visited at FSN 0x1234 and not again until
       the same FSN a lap later, where its old result must be gone
     - 8
   * - ``walk``
     - Three clean walks after a drain, with the POT evicting after each
     - 9
   * - ``reset_mid``, ``random_init``, ``soak``
     - Resets in mid-traffic with an access in the first cycle, random initial state, and twelve
       phases of changing traffic, modes and walks over 540,000 cycles
     - 10, 11, 12
   * - ``flush``
     - Three shared and three partitioned phases with overlapping selective walks of both
       threads, with entries cleared and entries of the same thread kept outside the selection
     - 13

Top-level tests
~~~~~~~~~~~~~~~

``dv/tests/top_tests.txt`` lists the random, directed and closure top-level tests.
``make test-top`` runs every line, ``HARNESS_TEST_JOBS`` at a time (all cores by default).

.. list-table::
   :header-rows: 1
   :widths: 26 60 14

   * - Test
     - What it covers
     - Seed
   * - ``smoke``
     - Thread 0 in single-thread mode, cache always ready
     - 1
   * - ``redirects``
     - Mispredicts, replays and starts, redirects out of range, two redirects of one thread,
       context changes, APB traffic
     - 11, 12
   * - ``replay_full``
     - Eight replays at a full share with the cache stalled
     - 21
   * - ``start_any_state``
     - Starts during the reset walk, during a quiesce, with a block-end record in the same cycle,
       and after resets in mid-traffic
     - 31
   * - ``two_redirects``
     - Shared mode, two redirects of one thread and redirects of both threads in one cycle, with
       two retires
     - 41
   * - ``mode_change``
     - Six mode changes under traffic with replays
     - 51
   * - ``errors``
     - Every input error, thread 1 inputs in single-thread mode, retire bursts, every APB error
     - 61
   * - ``apb``
     - Dense APB traffic with every error case and mode changes
     - 71
   * - ``reset_mid``
     - Five resets in mid-traffic, each followed by an access on every input in the first cycle
     - 81
   * - ``random_init``
     - Verilator random initial state, a reset in mid-traffic
     - 91, 92, 93
   * - ``soak``
     - Shared mode with every knob at a low rate, 60,000 retired blocks
     - 101
   * - ``asid_reuse``
     - Ten ASIDs per thread against eight map entries, so context IDs are reused often
     - 171, 172
   * - ``straddle_mode_change``
     - The last block before a mode change ends in the first half of a 4-byte instruction. The
       instruction completes from that block's own request, the quiesce ends within its bound,
       and fall-through requests reach the halfword past the window
     - 111
   * - ``bimodal_tenant``
     - Tenant A trains a bimodal counter to strongly not taken. Tenant B, on the same thread and
       row, predicts from the reset counter and trains its own row, which A then reads as the
       reset value. A reaches the branch the last time behind a taken conditional, so that its
       TAGE entry, allocated at the empty history after a start, misses
     - 121
   * - ``replay_keeps_tail``
     - A replay at (1, 2) with the whole 64-block share in flight. Blocks 1 to 63 are sent again
       unchanged (block 1 from slot 2 with its truncated end), nothing is predicted again, and
       the next new block takes the old tail FSN
     - 131
   * - ``epoch_drop``
     - A block predicted before a mode-change walk is retired after it. The record is dropped as
       out of range, trains no BTB entry, and the jump it held is not predicted after the walk
     - 141
   * - ``start_same_cycle_block_end``
     - Start redirects in the cycle of one or two block-end records of the same thread. The
       records count, and the first block after the start takes the FSN after them
     - 151
   * - ``two_thread_redirect_retire``
     - Both threads loop on L0 hits in shared mode at one block per cycle. In one cycle both
       lanes retire a block end and each thread takes a mispredict, and the rate, the L0 hits and
       the redirect counters are checked over 256-cycle windows
     - 161
   * - ``dense_redirects``
     - Shared mode with bursts of 40 cycles with a redirect in nearly every cycle: mispredicts on
       both ports, replays and starts, branch types drawn from all seven, both threads at once,
       context changes and redirects out of range
     - 181, 182
   * - ``registers``
     - Every register and counter read during the reset walk and checked against its reset value,
       unmapped and unaligned offsets, writes to read-only registers, counters and FLUSH, CTRL
       with every byte strobe and refused mode requests, ERR and CNT_CTRL with partial strobes,
       all with their PSLVERR checked, then six reads of every counter of both threads under
       traffic and a mode change. The harness compares every read with the model. Every test
       of the harness takes its register offsets and fields from the software header
       ``sw/chj_bpu_regs.h`` (through ``dv/harness/chj_reg_map.h``), and ``chj_harness.cpp``
       checks the header's ID fields, offsets, counter indexes, modes, flush kinds and ERR
       fields against the model's own constants at compile time, so a header that differs from
       the model fails the build and one that differs from the RTL fails these reads
     - 191
   * - ``registers_reset``
     - ``registers`` with eight resets of one to three cycles in an open scripted access, every
       other one in the last access of a script, and an APB access in the first cycle after each.
       A reset abandons the open access and the script, and the sweep starts again
     - 192
   * - ``path_repair``
     - Design-review row 5: a loop through a jalr with a period-3 target, an alternating
       conditional, jal, an indirect call and its return. After each taken redirect the model's
       history must equal block f's checkpoint with the conditionals below k, k's conditional
       bit and k's path bits applied, computed here from the checkpoint
     - 201
   * - ``pcl_backpressure``
     - Shared mode with load sites and chains in flight, ``i_pcl_req_ready`` at 0.6 with
       400-cycle stretches held low, responses jittered by up to 30 cycles
     - 211
   * - ``pcl_errors``
     - "No translation" on 30% of responses, responses with tags that are not outstanding, snoops
       out of flight and of other sizes
     - 221
   * - ``pcl_reset``, ``pcl_reset_answer``
     - Four resets with requests outstanding (40 to 80 cycles of latency), each followed by an
       access on every input in the first cycle. Old requests are never answered, or answered
       while the reset lasts
     - 231, 232
   * - ``chains_redirect``
     - Mispredicts, replays, starts and dense bursts of redirects of both threads while chains
       are in flight
     - 241
   * - ``chains_context``
     - Context and ASID changes, starts and mode changes while chains are in flight
       (design-review row 8), with CTRL writes that change the pre-computation fields
     - 251
   * - ``fsn_wrap``
     - Thread 0 past 70,000 blocks with load sites and chains throughout
     - 261
   * - ``mode_transitions``
     - All six changes between single-thread, shared and partitioned mode in turn, under traffic
       of both threads with replays, context changes and load sites. Thread 1 is started again
       after each change out of single-thread mode
     - 271, 272
   * - ``flush_traffic``
     - FLUSH kinds 1 to 4 accepted at least once in each of the three modes under traffic, with
       refused commands (reserved kinds, privilege 2, thread 1 in single-thread mode, a walking
       thread, a quiesce) between them, and the six mode transitions
     - 281
   * - ``chains_flush``
     - Shared mode with load sites and chains in flight, FLUSH kind 4 of the running ASIDs of both
       threads (at least six accepted) beside context changes (design-review row 8)
     - 291
   * - ``flush_errors``
     - Every FLUSH refusal of the interface document, each with its PSLVERR checked against the
       table: kinds 2 to 4 and the reserved kinds in the reset walk, any kind and a CTRL mode
       request in the quiesce of a kind 1 flush taken in the reset walk, thread 1 in single-thread
       mode, privilege 2, a thread whose walk runs, and kinds 1 and 2 during a mode change started
       while selective walks run. Beside them the accepted cases: kind 4 of an unmapped ASID
       (``flush_busy`` and ``thread_walk`` stay 0), walks of both threads at once in shared and
       partitioned mode, kind 1 in partitioned mode. STATUS is read after each change of state
     - 301
   * - ``flush_epoch``
     - Design-review row 9 through a selective walk: a block of a jump not yet in the BTB is
       predicted, FLUSH kind 2 of its thread is taken with the block in flight, and the block
       retires after the walk. Its record must be dropped for its epoch (model event), the BTB
       must not hold the jump (model table), and the next visit must be predicted as a
       fall-through block. A positive control first shows the same jump allocated without a walk
     - 311
   * - ``asid_flush_tenant``
     - Design-review row 16: tenant A trains a conditional branch, a call and its return (return
       predicted from the return stack), then FLUSH kind 4 of A's ASID. No entry of context ID 0
       is left in any table or return stack of the model, the map keeps the ASID on context ID 0,
       and a new tenant on the same ASID predicts A's branch, call and return windows as
       fall-through blocks
     - 321
   * - ``cid_reuse_nine``
     - Nine ASIDs in turn on thread 0. The first trains a jump (positive control), the next seven
       take the free map entries without a walk, and the ninth reuses context ID 0.
       ``thread_walk`` reads 1 after the reusing start, no entry of context ID 0 is left in the
       model when the walk ends, and the ninth ASID's first block at the jump's window is a
       fall-through block
     - 331
   * - ``reuse_quiesce_chains``
     - Thread 0 maps ASIDs 1 to 8 and runs ASID 1 in a virtual-dispatch loop whose object loads
       launch chains that load the function pointer. Loads are snooped 30 to 60 cycles after
       their block is sent. Just after a launch the snoops are held and a mode change is
       written. Under quiesce, with a chain in flight, a mispredict at the last instruction of the
       newest sent block brings a ninth ASID, which reuses context ID 0, and then the held object
       loads of at least three older blocks are snooped. Every pre-computation request must
       carry ASID 1, STATUS must show ``thread_walk`` under quiesce, and the run fails unless the
       reuse, the chain in flight and the late snoops all happened. A reuse under quiesce that
       walks nothing fails on the first request of ASID 9
     - 551, 552
   * - ``reuse_flush_chains``
     - As ``reuse_quiesce_chains``, in the quiesce of a FLUSH kind 1
     - 561
   * - ``reuse_restart_epoch``
     - Thread 0 maps ASIDs 1 to 8 and runs ASID 1 through block B, which ends in a taken jal at
       slot 3 not yet in the BTB, into B+1. With retire held, 256 execute mispredicts at (B+1, 3)
       three cycles apart, each with a new ASID, restart the walk of thread 0. After the walk B
       retires, its record must be dropped for its epoch (model event), the BTB must not hold the
       jal (model table), and ASID 257, which then holds context ID 0, must see its first block
       at B's address predicted as a fall-through block. A design whose epoch steps at every
       restart accepts B's record
     - 571
   * - ``part_flush_training``
     - Design-review row 17 in partitioned mode: a block of thread 0 is predicted before FLUSH
       kind 2 of thread 1 and retires during thread 1's walk. Thread 0's epoch does not move, its
       record trains, and after FLUSH kinds 3 and 4 of thread 1 both of thread 0's jumps are
       still predicted
     - 341
   * - ``window_alias``
     - Each consumer loads the next site's object, so a producer and the previous consumer hold
       one value in the window when a consumer looks up its base, and only the newest is linked
     - 271
   * - ``readahead_contention``
     - Shared mode with chains of up to four loads on both threads and every response one cycle
       after its transfer, so responses come back before read-aheads held up on the shared
       dependence-table read port
     - 281
   * - ``readahead_urgent``
     - Thread 0 loops on one block while a producer and two loads teach two load-to-load links.
       Then, four times, flood loads on both lanes fill the learning queue while the producer
       launches a chain. The chain's first load is answered one cycle after its transfer, so its
       value is held while learning is urgent and takes the shared port. The scenario checks in
       the model that the chain is granted the port after its response and that its step load is
       presented three cycles after the grant. A design that uses the link in its grant cycle
       presents the step load one cycle early, which the comparison fails
     - 401
   * - ``port_register_reset``
     - A start, a mispredict, a block-end record and a snoop of thread 0 are presented in the
       last reset cycle. Thread 0's start is presented in cycle 2046 (seed 421) or 2045 (seed
       422), and thread 1's, which single-thread mode drops, in the other cycle. The first fetch
       request must be FSN 0 at the start PC in cycle 2053 or 2052. Thread 0 then runs 400 blocks
       through 48 windows of taken jumps, and ERR, ``errors``, ``snoops_dropped`` and
       ``redir_start`` must read 0, 0, 0 and 1, and thread 1's ``inputs_dropped`` 1
     - 421, 422
   * - ``retire_after_redirect``
     - Every block of a straight stream ends in a taken jump that the BTB misses, so each block is
       truncated by a mispredict, and the core presents the block-end record of the new end in
       the cycle right after the mispredict (at least 60 times, with ERR and ``errors`` 0 after
       them). Then the head block's block-end record and a mispredict of that block are presented
       in one cycle. The record frees the block first, so the mispredict must be dropped with
       ``redirect_range`` alone (ERR 0x1, ``errors`` 1)
     - 431
   * - ``scrub_tail_parked``
     - Shared mode. Thread 0 loops on one block, a producer and a consumer load teach a link, and
       a chain launched from a block of quarter 0 is left waiting for its load. Retire stops 32
       blocks short of 0xFFFF, so thread 0's tail parks there for 400 cycles. The chain must be
       aborted at the end of the first parked cycle, before block 0xFFFF is written, and the
       counters read while parked must show one launch and one abort. Then retire stops at
       0x3FDF for both threads, thread 1 is started, and both tails park at 0x3FFF, so both
       threads scrub in the same cycles for 400 cycles with no further abort and no error
     - 441
   * - ``learn_counters``
     - Flood loads, load sites, stale snoops and chains answered one cycle after each transfer in
       single-thread mode, with eight sweeps of every counter under traffic. The learning queue
       fills, so ``learn_dropped``, ``launch_dropped``, ``learn_filtered`` and ``snoops_dropped``
       each read a value other than 0 at least four times, compared with the model
     - 351
   * - ``stall_hint_register``
     - Shared mode, both threads looping, the cache not ready in a quarter of the cycles and stall
       hints that change every one to three cycles. The run needs 200 requests chosen while
       their thread's hint was high in the cycle of the choice and low in the cycle before, and 50
       cycles in which both threads wanted a slot under unequal hints of the cycle before, so a
       design that reads the hint of the current cycle fails the comparison or the stall hint check
     - 371
   * - ``hold_mutual``
     - Shared mode, three rounds of FLUSH kind 2 of both threads at once with random stall hints, so
       that both threads walk and reach 16 credits with two-cycle requests again and again (at
       least 20 such arbitrated cycles and 3 x 2048 walk steps are required, and each thread must
       be held at least once). The credit floor check fails a window of 14. With the hold rule
       that releases both threads, seeds 351 and 352 fail it in cycles 6338 and 8026. Both seeds
       also print 14 as the lowest charge of a window in which a thread had a request in every
       cycle, held cycles included, because a held thread wants nothing and the guarantee covers
       only the windows in which it wants
     - 351, 352
   * - ``part_alias_16k``
     - Partitioned mode: two pairs of jumps at the same slot in windows 16 KiB apart (window bit 9
       apart, so each pair shares a BTB set of thread 0's half) run in a loop. After training,
       three laps must predict every jump with its own target and no mispredict may follow, and the
       model's BTB set must hold two entries of each pair. With a tag without window bit 9 the
       second jump of a pair hits the first one's entry
     - 361
   * - ``chain_scrub_abort``
     - Thread 0 loops on one block while a producer and a consumer load, snooped twice, teach a
       load-to-load link. A third producer load launches a chain, and its request is transferred
       and left unanswered. The chain must be aborted in the first cycle that starts with the
       thread's tail at 65535, with no redirect of the thread near it, and keep its entry until its response. The late response
       is discarded (no completion, no ``pcl_tag``). A fourth producer load then launches a chain
       into the freed entry, which ends without a result. The chain counters and ERR are read
       before and after
     - 391
   * - ``chain_scrub``
     - Closure test: chains whose loads are never accepted, aborted by the FSN wraparound scrub
       alone over 66,000 blocks of thread 0
     - 381
   * - ``btb_type7``
     - Closure test: taken jumps retired with the reserved branch type 7, which the s2 walk skips
     - 391
   * - ``btb_victim_in_flight``
     - Design-review row 29. Thread 0 runs a jump at slot 2 of a window to slot 6 of the same
       window, a jump at slot 10 to a far window and a jump back. On the first lap both blocks of
       the window read the set empty, so both allocate from one summary (the model must show the
       second block's summary empty). After training, three laps must predict every jump with no
       mispredict, and the model's set must hold slot 2 in way 0 and slot 10 in way 1. Then, in
       shared mode, thread 1 runs a jump in a window 1,024 windows away (the same set) while
       thread 0's first lap is in flight, and the set must end with all three jumps. A victim
       chosen from the summary alone puts two of them in one way and fails the first lap after
       training
     - 401
   * - ``snoop_mode_change``
     - All six mode changes under traffic of both threads with load sites, chains and producer
       loads that stride through arrays. From the CTRL write until STATUS shows the walk, and from
       16 cycles before the expected walk end to 40 cycles after it, both snoop lanes carry a
       doubleword producer snoop in every cycle, of a random thread, with an FSN in flight when
       the change was written, of a block transferred since, or of a block not yet transferred.
       STATUS is read back to back while a change is pending, so the walk start, and with it the
       walk end, is known within one transfer. Every counter of both threads is read after each
       window, and no mode change is written before those reads
     - 411
   * - ``selflink_list``
     - Design-review row 11. Thread 0 walks a circular list of 61 nodes of four types. Each
       iteration loads the node's vtable pointer, loads the function pointer, makes the indirect
       call (a function of 12 blocks) and loads the next pointer (O). The loads are snooped with
       the FSN of their block, and the load port is answered from the list one or two cycles after
       each transfer. The next pointer links to itself, so chains that follow the self-link compute
       the target of the call after next. Every PBT result is checked in the cycle in which the
       model writes it: a simple result must carry the target of the call that follows its O
       instance, and a lookahead result the target of the call after that. Every used result of a
       correct-path block must carry the target of that block's own call. The vtables are spaced as
       a Golomb ruler, neighbouring nodes differ in type and no two neighbouring list strides are
       equal, so no stride is confirmed and every lookahead result comes from the self-link. The
       run needs 100 results of each kind, 100 used lookahead results and 100 next-pointer loads.
       With the model changed to tag self-link chains simple, the run fails on the first result
     - 451
   * - ``walk_rows``
     - Selective walks against the row table of the architecture document, in single-thread,
       shared and partitioned mode in turn. Thread 0 trains a jump or a conditional in the
       windows of BTB sets 0, 511, 512 and 1023 (the first and last set of each thread's half in
       partitioned mode) in ASIDs A and B, and outside single-thread mode thread 1 does the same in
       ASID C. Each context also runs a loop with an alternating conditional and an indirect jump
       with alternating targets, so that TAGE and ITTAGE allocate. Then FLUSH kind 4 of A, kind 2
       of thread 0 and, outside single-thread mode, kind 2 of thread 1 are written. Each kind 2
       flush must find selected BTB, bimodal, TAGE and ITTAGE entries. After each
       walk the flushed probes must be fetched as fall-through blocks and the others still
       predicted. The model must hold no selected entry in any table and every other BTB entry
       unchanged, with the same number of other bimodal, TAGE and ITTAGE entries, and the walk
       must have lasted at least its 2,048 two-cycle steps (1,024 in shared mode, 1,024 four-cycle
       steps in partitioned mode) from the FLUSH write. With the model's walk missing the last row
       of a half, walking the bimodal rows of shared mode without the thread bit, or walking the
       TAGE or ITTAGE rows of thread 0's half for thread 1 in partitioned mode, the run fails. Only
       the BTB probes are seen at the ports. The other tables are checked in the model, and the
       design is held to the model by the comparison
     - 461
   * - ``hist_squash_mix``
     - Overrides and waits in s2 in both threads at a high rate, against everything that meets
       them in the history unit. Each thread walks a self-linked list of its own as in
       ``selflink_list``, with two conditionals in every called function whose directions repeat
       every two and three iterations, so that many overrides carry two history bits. The loads
       are answered 3 to 20 cycles after their request, so that calls often reach s2 with their
       chain running. The loops of the two threads use different dependence sets and PBT
       entries. Stall hints change every one to three cycles, the cache takes a request in three
       cycles of four and is held off now and then for 60 to 119 cycles until the shares fill,
       each thread is restarted at its loop about every 200 cycles, and the core sends every other
       mispredict on the predecode port. The run goes through shared, partitioned, shared,
       partitioned and shared mode, and each phase lasts until both threads have waited 150 times
       and overridden 300 times in it. Seed 471 hits every ``squash.*`` bin but
       ``squash.override.quiesce``, so the list runs seed 472, which hits all of them (runs of
       seeds 471 to 474 against the model alone, and of seed 472 against the design)
     - 472
   * - ``wrap_edge_single``, ``wrap_edge_shared``, ``wrap_edge_part``
     - Redirects at the FSN wraparound edge in single-thread, shared and partitioned mode. Each
       thread walks its own self-linked list as in ``selflink_list`` until its head reaches
       0xFFFF, where retire is held. Then, in each of 96 rounds, the thread is started again at
       its O block, so that the O load takes FSN 0xFFFF and the V and F loads take 0x0000, and a
       replay or a mispredict at 0xFFFF or at 0x0000 follows the transfer of block 0x0000 after
       0 to 5 cycles (half of the rounds) or 0 to 63 cycles. The redirects meet the other
       block's snoops in P0, P1 and P2, its chains, PBT results and POT instances, which a
       redirect at 0xFFFF must drop and one at 0x0000 must keep. The first round goes without a
       start, so that chains of retired loads meet a redirect. Thread 1's functions are one block
       longer and its records retire one cycle later, so that the calls of both threads retire in
       one cycle now and then. Every counter of both threads is read after the rounds. With the
       model's age rule, FTQ replay rewind, chain abort or POT drop changed to compare raw FSNs,
       the single and partitioned runs fail. With the first two changes, ``fsn_wrap``,
       ``chain_scrub``, ``chain_scrub_abort`` and ``scrub_tail_parked`` pass. With lane 1's
       load-to-jalr lookup taking lane 0's record, the shared run fails on a counter read and
       ``hist_squash_mix`` passes
     - 501
   * - ``use_alt_two_lanes``
     - Shared mode. Each thread runs a ring of four blocks, each with conditionals at slots 2
       and 4 whose outcomes follow a period of three with one flip in four drawn at random, so
       that TAGE keeps allocating weak providers that differ from the alternate. The two
       conditionals of a block retire in one cycle, and retire is held for 12 of every 40 cycles.
       Thread 0 runs alone for 50,000 cycles, then thread 1 joins with its records one cycle
       later for 50,000 cycles, and every counter is read at the end. With the model's second
       use-alternate step of a cycle starting from the counter at the start of the cycle, the
       run fails, and ``chains_flush``, ``chains_redirect``, ``pcl_backpressure`` and
       ``reset_mid`` pass
     - 513
   * - ``jalr_two_calls``
     - Two indirect calls in one window (slots 2 and 6), each fed by a load of its own in a
       block 12 blocks ahead, with targets and load addresses drawn anew in each of 3,000
       iterations, so that both PBT entries hold results and nearly every call uses one. The
       block from slot 0 has both calls as BTB hits and must use the first one's result, and the
       block from slot 4 has the first call below its start slot and must use the second one's.
       With the model's check taking the jalr from the last or the lowest indirect hit of the set,
       the run fails on the first used result
     - 521
   * - ``learn_same_set``
     - Shared mode, two list walks as in ``wrap_edge_shared``, with thread 1's loop placed so
       that its F load (seed 531) or its O load (seed 532) has the dependence set of thread 0's
       F load. Thread 0's load-to-jalr requests then meet, in one cycle and one set, thread 1's
       load-to-jalr requests (531) or its load-to-load requests (532). Each thread runs 900
       iterations, and every counter is read at the end. With lane 1's load-to-jalr lookup
       taking lane 0's record, seed 531 fails on a counter read
     - 531, 532
   * - ``pot_fill``
     - Both threads loop over 16 blocks of one load each (16 O PCs in 16 dependence sets, at
       addresses drawn anew), each load feeding an indirect call of its own further on, so that
       every load learns a load-to-jalr link and its chains complete. The completions allocate
       POT entries up to the last one, the 32 entries in shared mode (seed 541) or the 16 of each
       thread's half in partitioned mode (seed 542). Each thread runs 40 iterations, and every
       counter is read at the end. With the model's search for an invalid entry stopping before
       the last entry of the range, seed 541 fails on a counter read and seed 542 passes
     - 541, 542
   * - ``reset_write_slot``
     - Partitioned mode with both threads training. Per thread, one-cycle resets in c+1 (twice), c
       and c+2 of a two-cycle write slot that the model starts in cycle c, each followed by the
       mode change and 4,000 cycles of traffic. A reset not placed fails the run
     - 611, 618
   * - ``reset_power_up``
     - As ``reset_write_slot``, with ``rst_n`` low for the first rising edge only, from Verilator
       random initial state, and no reset later
     - 621 to 626
   * - ``hist_tenant_start_single``, ``hist_tenant_start_shared``
     - Context isolation of the histories at a start redirect, in single-thread and in shared
       mode. Thread 0 runs tenant B (supervisor, ASID 9), whose loop calls four methods in turn
       from an indirect call at K, each returning to a jal back to K, until 150 calls in a row
       are predicted. Then, five times, a start switches to a tenant A (user or supervisor, ASID
       1 or 9, never B's context) and a start returns to B at K. The first A runs no branch, and
       each of the other four runs jals whose path bits equal those that B's loop has after one
       of the four methods. B's loop retires nothing after its training, so the entries that
       predict K stay the same, and B's first prediction at K must be the same after every A.
       The run confirms from the model's ITTAGE that each of the four A histories would have
       steered B to a different method, namely the one after its own, and that the model cleared
       at each switch. With the model's clears removed, the run fails on a steering A
     - 551, 552, 553
   * - ``hist_tenant_change_single``, ``hist_tenant_change_shared``
     - As ``hist_tenant_start_single``, with an execute mispredict at a block of A to K that
       carries B's context as the switch. The As differ from B in privilege, in the ASID or in
       both. The A jals leave three path bits, and the redirect to K adds the fourth
     - 561, 562
   * - ``hist_tenant_older_single``, ``hist_tenant_older_shared``
     - As ``hist_tenant_change_single``, with a mispredict at a block still in flight after a
       younger execute mispredict that cleared, over three switches of five runs each. With
       retire held, the younger mispredict at A's youngest block switches to B, and 6 to 11
       cycles later a mispredict at an A block two blocks older goes to K, on the execute port
       with B's context (so it is not a context change) or on the predecode port. In the third
       switch the jals run in B's own context, a mispredict at the youngest block switches to an
       A, one at the next older block switches back to B, and a mispredict at a block older
       still goes to K. That block is of B's context and marked, and the scenario checks both in
       the model. Every mispredict to K clears, because its block was in flight at a clear. With
       the model's clear mark removed, the run fails on the first switch, and with the mark
       replaced by a compare of the block's context with the thread's, on the third
     - 571, 572
   * - ``hist_fold_leak_single``, ``hist_fold_leak_shared``
     - A context change after the global history buffer has wrapped. Tenant B's loop head holds
       a conditional that is taken three times in four, counted from each switch to B, and B is
       started again until TAGE predicts its first eight conditionals after a switch. Tenant A
       runs a loop that pushes 560 zeros, ones, or alternating bits over the whole buffer, and
       thread 0 then switches to B with a start (single-thread mode) or an execute mispredict
       with B's context (shared mode), with retire held. B's first 12 blocks must be the same
       after every A, and the first not-taken prediction must come from a TAGE provider. The run
       confirms from the model's buffer before each clear that the ones and alternating bits
       would have reached B's folds through the bits leaving each window, had the clear kept
       the buffer. With the model's clear keeping the buffer, the run fails on B's first
       not-taken block
     - 581, 582
   * - ``hist_mark_cycle_single``, ``hist_mark_cycle_shared``, ``hist_mark_cycle_part``
     - The cycles of the clear marks. As ``hist_tenant_older_single``, with the older mispredict
       presented one cycle after the younger one, so that it is accepted in the cycle that
       presents the younger one's clear, or two cycles after it, so that it is accepted in the
       first cycle after the marks are set. The older redirect goes on the execute port with B's
       context and on the predecode port in turn. In single-thread mode 36 A blocks are held,
       the older block lies in the lower and in the upper half of the FTQ in turn, and the
       two-cycle switch runs twice. The shared version runs on thread 1 and adds the two
       switches of ``hist_tenant_older_shared``. The partitioned version runs on thread 0. With
       the model's mispredict not seeing the marks that the clear of its own cycle sets, all three
       fail in the first one-cycle run, and with the marks set one cycle late (a mispredict in
       the cycle of the clear still clearing), in the first two-cycle run. With the predecode
       port ignoring the marks, all three fail in the first predecode run. With the marks of
       single-thread mode placed by the index of shared mode, the single version fails in an
       upper-half run, and with those of the other modes placed by the index of single-thread
       mode, the shared and the partitioned version fail. With thread 1's marks never set, the
       shared version fails
     - 591, 592, 593
   * - ``hist_mark_rewrite_single``, ``hist_mark_rewrite_shared``
     - A block written after a clear carries no mark. B's jals run in B's own context with retire
       held until 12 straight blocks are held, and a mispredict at the youngest switches to an A,
       which marks them. A start of B then squashes them, so that B's jals and straight blocks
       are written into the marked entries again. A mispredict at such a block (execute with
       B's context, or predecode) goes to K and restores the block's checkpoint, so B's first
       prediction at K must be the method after m. The single version runs on thread 0 and the
       shared one on thread 1. With the model's s2 write keeping the mark of its entry, both fail
       in the first run
     - 594, 595
   * - ``hist_mark_other_shared``, ``hist_mark_other_part``
     - A clear never marks the other thread's blocks. The other thread runs a two-block loop in a
       user context. While B's jals and straight blocks are held, it takes an execute mispredict
       at its newest block with a new ASID, which clears its own histories, and 1, 2, 3 or 8
       cycles later a mispredict at a held B block (execute with B's context, or predecode) goes
       to K and must restore. Thread 0 is under test in shared mode and thread 1 in partitioned
       mode. With the model's clear marking the blocks of both threads, both fail in the first
       run
     - 596, 597
   * - ``hist_mark_replay_single``, ``hist_mark_replay_shared``
     - A replay never clears the histories or changes the context. Tenant A runs straight code
       with retire held, and a mispredict at its newest block switches to B's jals, so the clear
       marks A's blocks. B's straight code after the jals is longer than the thread's share, so
       the thread stops predicting before the jal to K. While it waits, a replay at a marked A
       block with B's privilege and ASID, and then one at a B block with A's, send the blocks
       again. Retire is released, and B's first prediction at K must be the method after m, from
       the path history of B's jals. The single version runs on thread 0 and the shared one on
       thread 1. With the model's replay taking its privilege and ASID as a context change, both
       fail in the first run, and with the replay clearing at a marked block, in the first run
       whose jals leave path bits
     - 598, 599
   * - ``hist_mark_map_miss``
     - An execute mispredict whose ASID misses the map is a context change, also when its reuse
       gives the thread's own context ID. Thread 0 maps eight ASIDs to context IDs 0 to 7, runs
       the first again in a loop that pushes ones over the whole buffer, and takes an execute
       mispredict at its newest block with a ninth ASID and the same privilege. The reuse gives
       context ID 0, so the context stays the same, and its walk removes the entries of context
       ID 0. Tenant C's loop head holds a conditional that is taken three times in four, counted
       from each switch. C runs 40 iterations from the cleared history and is then started four
       times, and the first of these rounds must take its first not-taken prediction from a TAGE
       entry, trained after the switch. With the model restoring at such a mispredict, the run
       fails while C runs after the switch
     - 590

Program tests
~~~~~~~~~~~~~

``dv/tests/program_tests.txt`` replays each program of ``dv/tests/cases`` from its Spike commit
log, alone on thread 0 and in two-thread mixes. The lines run in single-thread mode alone and in
shared mode as mixes, except ``pce_part_alias`` and ``part_list_random_hostile``, which run in
partitioned mode. ``make test-programs`` runs every line.

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Test
     - What it covers
     - Seed
   * - one line per program, from ``loop_kernel`` to ``hostile_alias``
     - The program on thread 0 with random backpressure, stall hints, replays, wrong-path
       predecode redirects, and redirect and retire latencies that differ from line to line
     - 1 to 13
   * - ``rvc_jalr_edge``
     - Compressed indirect call and return in the last halfword, 4-byte jalr across the window end
     - 14
   * - ``call_leaf_loop``, ``call_leaf_loop_l0``
     - Design-review row 4: back-to-back call and return blocks, with traffic and with the cache
       always ready (L0 hits). ``ret_mispredict`` must not rise after the first round
     - 15, 16
   * - ``deep_calls``
     - Design-review row 2 and recursion past 32 frames: deep and repeated call chains with
       mispredicted branches in flight
     - 17
   * - ``mix_vcall_call_return``
     - ``vcall_list_random`` with ``call_return``
     - 21
   * - ``mix_recursion_jump_table``
     - ``recursion`` with ``jump_table``
     - 22
   * - ``mix_loop_hostile``
     - ``loop_kernel`` with ``hostile_alias``
     - 23
   * - ``mix_*_hostile``
     - Each of the six ``vcall`` programs with ``hostile_alias`` on thread 1
     - 24 to 29
   * - ``vcall_array_shuffled``, ``vcall_list_shuffled``
     - The reshuffled dispatch programs with traffic, pre-computation on
     - 60, 61
   * - ``device_fifo``
     - Design-review row 14: the learned link from the driver's pointer load leads chains to the
       FIFO register. At least one request must reach the device region and at least one chain
       must end with ``chain_no_trans``, the core model answers them without any access, and the
       FIFO model sees every entry read back in order
     - 18
   * - ``vcall_list_long_wrap``
     - ``vcall_list_long`` past 65,536 blocks of thread 0, so the FSN wraps with live PBT results
       and POT instances, with out-of-order responses. At least one chain must complete and one
       result be used
     - 19
   * - ``pce_late_completion``
     - Responses 20 cycles late and ``wait_limit`` 15: chains that complete after their jalr was
       fetched. At least one wait (``pce_wait``) and one completion are required
     - 62
   * - ``pce_redirects``
     - Design-review rows 5, 8 and 10: a high replay rate, wrong-path predecode redirects and
       wrong-path snoops with chains in flight. At least one chain must be aborted
     - 63
   * - ``pce_replay_live``
     - Replays that remove live references: replayed blocks' chains are aborted and their loads
       snooped again. At least one abort and one completion are required
     - 64
   * - ``pce_port_stress``
     - Ready at 0.5, 500-cycle stretches of ready low, jittered responses, tags that are not
       outstanding and "no translation". At least one ``pcl_rsp_dropped`` and one
       ``chain_no_trans`` are required
     - 65
   * - ``pce_list_selflink``
     - Design-review row 11 at program level: ``vcall_list_interleaved``, in which neighbouring
       objects always differ in type, so a self-link result used for the current instance would
       give the wrong target every time. At least 50 results must be used and at least 80% of
       them must retire with the right target (``pce_correct`` against ``pce_used``, which also
       counts blocks that a redirect later squashed)
     - 67
   * - ``pce_wait_squash_end``
     - ``vcall_array_shuffled`` with responses 8 to 16 cycles late and ``wait_limit`` 12: waits
       whose chains all complete, end or are aborted in the squash cycle. At least 20 such waits
       are required, and the thread must be free to predict from the second cycle after the
       squash (``cover_wait_empty=20``)
     - 68
   * - ``pce_part_alias``
     - ``pce_part_alias`` in partitioned mode, responses two cycles after each transfer: sites whose
       loads and calls share a dependence set, a stride entry and a PBT entry, and whose tags
       differ only in the hash bit that the index gives up. Each must keep its own links and
       results. At least 100 launch reads, stride updates and jalr blocks that meet the other
       site's entry, and 50 used results, are required
     - 69
   * - ``learn_lane1_filter``
     - Design-review row 32: ``vcall_list_sorted``, whose vtable-pointer loads often sit in lane
       1 behind the object-pointer load of lane 0 in the same cycle. At least 500 such requests
       must be filtered with lane 0's launch data (``cover_lane1_filtered=500``)
     - 70
   * - ``mix_shuffled_pair``
     - The two reshuffled programs as a two-thread mix with pre-computation on
     - 66
   * - ``list_pairs``
     - ``list_pairs`` with traffic: a chain launched over the link to the other next-pointer load
       reads that load's link back to its origin load and becomes a lookahead chain on the shared
       read port. At least one chain must complete
     - 71
   * - ``walk_share_loop_hostile``
     - Design-review row 12: ``loop_kernel`` with ``hostile_alias`` in shared mode, thread 1
       flushing itself again and again. Thread 0's ``pred_slots`` plus ``write_stolen`` over
       1,000-cycle windows inside thread 1's walks must be at least 45% of the cycles
       (``walk_share=1``)
     - 34
   * - ``part_list_random_hostile``
     - ``vcall_list_random`` with ``hostile_alias`` in partitioned mode, thread 1 switching through
       ten ASIDs, so its context-ID reuse walks run beside thread 0's chains
     - 35
   * - ``perf_loop_kernel``
     - Throughput target, run by ``make perf`` from ``dv/tests/perf_tests.txt``
     - 31
   * - ``perf_share_loop_hostile``
     - Slot share target with a heavily training thread, run by ``make perf``
     - 32
   * - ``perf_mispredicts_*``
     - Mispredictions of each single-thread program, run by ``make perf``
     - 41 to 56

Assertions
----------

Every RTL module but two ends with concurrent assertions on its own rules, and every test runs
with them on. Among them:

* FTQ occupancy stays within the thread's share, issue stays between head and tail, an FTQ write
  never finds the share full, a presented request is held until it is transferred, and a request
  length is 1 to 17.
* At most one of a prediction slot and a write slot is granted in a cycle, none during a walk,
  and a grant always goes to a thread that may take it. Each thread's credit count equals the
  charged cycles in its window, and a thread that has wanted a slot for a whole window holds at
  least 15 credits.
* No BTB or bimodal RAM is read in a cycle that writes it or walks it.
* The update queues never overflow, and a write slot always writes something.
* The walker row stays below 2048, a walk advances one row per cycle and ends after the last.
* ``o_pready`` is asserted exactly in the cycle after the first access cycle and never in it,
  nothing responds in reset, PSLVERR and PRDATA are 0 outside the completing cycle, and a register
  write or FLUSH command acts only in the first access cycle.

* At the block's ports nothing is presented in reset, a fetch request's length and end slot agree
  with its start slot and end type, and an idle pre-computation port shows zero fields and never
  a tag of 8 or more (``chj_bpu_top``).
* The dependence predictor's table pops only a learning queue that holds a request outside a walk,
  its per-cycle drop and filter counts stay within the number of sources, and a launch presented
  to the engine comes from a live P1 snoop outside a walk (``chj_dep_pred``).

The priority encoder (``chj_prio_enc``) has no clock and checks its result with immediate ``assert final`` statements. The training lane (``chj_train_lane``) has no clock and no assertions of its own. Its records
reach the assertions of ``chj_train_write`` and ``chj_train_queue`` and the comparison with the
model.

Formal proofs
-------------

The proofs in ``dv/formal`` run in SymbiYosys on the RTL of one unit at a time. Each unit has a
checker module (``chj_<unit>_check.sv``) that sees only the unit's ports. The checker computes
what the specification expects from those ports with registers of its own (a shadow count, a
charge window, a tracked entry, the expected repaired state), and states every property twice:
under ``FORMAL`` as immediate assertions or a clocked ``assert property`` of one expression, and
otherwise as concurrent SVA. ``dv/formal/binds.f`` binds the checkers into the design, so the
SVA forms run in every top-level harness test and the priority encoder's checker in its unit
test. For a proof, ``dv/formal/run_formal.sh`` wraps the unit and its checker in a top module
made from the unit's header. A core unit is read with its own assertions ignored, because some
of them use SVA that the Yosys front end does not read, while ``chj_prio_enc`` is read whole, so
its own assertions are proved as well. ``make formal`` runs the proofs of as many proof files at
a time as half the machine's cores (``FORMAL_JOBS``), the tasks of one file one after another,
because they share the file's status database.

The two lists are ``FORMAL_PROOFS`` and ``FORMAL_LONG_PROOFS`` in the Makefile.

The run prints one line per proof: proved (by induction at depth k for the SMT engine), bounded
at depth N, or a failure or an undecided result, either of which fails the target.
``FORMAL_TIMEOUT`` (1800 s by default, 3600 s in ``make formal-long``) bounds each proof. The run
times of the ``make formal`` tasks below come from the ``.ci/run`` of the release on an idle
machine (four proof files at a time, 60 s for all 23), on commit ``e78bd6d``, whose RTL and proof
files are those of ``97955b0``. Those of ``make formal-long`` come from one run of the
target on the release commit ``97955b0``, its four proofs side by side on a machine that also ran
synthesis, coverage and the performance runs. That run failed, because ``ftq.sby:bmc`` was cut off
undecided, and the FTQ figure comes from a second run of that proof alone (below).
Of ``make formal-long``, only ``ftq.sby:bmc`` has been run on the current RTL (commit
``d8f4118``, below). The ``make formal`` proofs, ``ftq.sby:step_marks`` among them, pass in the
``.ci/run`` of the current RTL (make targets, below).

Every assumption is a port contract of the interface document or an input contract of the
architecture document, and the checker names it in a comment. Reset is asserted in the first
cycle, and the initial state is otherwise free, so no proof relies on initial values.

Where a rule is stated on state that a unit passes between its submodules, the checker is bound
to the submodule and only asserts, and the input contracts sit in a separate module on the
unit's ports (``chj_<unit>_env.sv``), which ``run_formal.sh`` places in the wrapper instead of a
checker. The correspondence proof works this way. Its checker is bound to ``chj_corr_check``,
whose ports carry the PBT and the POT as they stand at the start of the cycle, and the proof
runs on the whole of ``chj_corr``. The PBT drives those ports only outside synthesis, so this
proof reads the RTL with ``-U SYNTHESIS`` (``read_slang`` defines ``SYNTHESIS`` by default, and
the checker would otherwise see an empty PBT). A second checker, ``chj_corr_recent_check``, is
bound to ``chj_corr`` itself. It reads the redirects, the FSNs and the s2 block at the unit's
ports, the tables on the wires between its submodules, and the POT allocation inside
``chj_corr_pot`` through hierarchical names in its bind.

Induction needs more than the properties. Where the checker's own registers must agree with
registers of the unit, the checker also takes those registers through extra ports, and a bind
file of its own (``chj_smt_arb_binds.sv``, ``chj_ftq_ptrs_binds.sv``, ``chj_ftq_binds.sv``)
connects them: the arbiter's charge history, credit counts, second-cycle and tie registers, the
pointers' open head block and pending replay, and for the FTQ payload the issue pointers, pending
replays, tail-row copies, entry flops, held truncations, output stages and the rows of the
request, truncated-end and metadata arrays (the arrays of the behavioural RAM model). These
proofs read the unit with the checker bound into it, so the unit is the top module. The
correspondence checker takes the s2 registers of ``chj_corr_check`` in the same way
(``chj_corr_binds.sv``): the block, the hit and confidence of its PBT entry, its two results and
their POT lists as corrected for the writes of the s1 cycle. A lemma on a submodule's ports gets
a checker of its own (``chj_corr_list_check.sv`` on ``chj_corr_pot``). Every lemma is asserted
and proved like a property and runs as concurrent SVA in the harness.

The correspondence proof is split into five induction tasks, each of which assumes only
properties that an earlier task proves. ``prove_tables`` proves the list lemma and the unique
POT keys. ``prove_stage`` (the s2 registers against the tables) and ``prove_shadow`` (the tracked
POT entry against the checker's own list) assume those two. ``prove_use`` assumes the table and
stage lemmas, and ``prove_recent`` assumes the table lemmas, ``ap_use`` and ``ap_shadow``. The
script of each task turns the properties that it assumes into assumptions
(``chformal -assert2assume``) and removes the ones that it neither proves nor needs, so that each
task asserts only its own. The order has no cycle, and every assumed property is proved to hold
in every reachable state, so together the tasks prove every property. ``cover_small`` checks
that the assumptions leave the cases of interest reachable: within 10 cycles of reset it reaches
a used simple result, a used lookahead result and a use whose O lies in the block itself, each
of the tracked O, and a tracked list whose every instance is valid.

Reduced sizes
~~~~~~~~~~~~~

A proof that does not close at the shipped size is also run by induction at a reduced size.
The package takes each of the sizes below from a define when it is set and otherwise keeps the
shipped value. Only the ``.sby`` files set these defines, so simulation, lint, synthesis and
``make elab`` build the shipped sizes. The widths and counts that follow from a size (index
and count widths, ``FTQ_SHARE_SMT``, the FSN quarters, ``CREDIT_MIN``) are derived from it in
the package at every size.

=============================  =======  =======  ==============================================
Define                         Shipped  Reduced  Proofs
=============================  =======  =======  ==============================================
``CHJ_FORMAL_CREDIT_WINDOW``   32       20       ``smt_arb.sby:prove_small``
``CHJ_FORMAL_FTQ_DEPTH``       64       8, 4     ``ftq_ptrs`` and ``ftq`` (8), ``corr`` (4)
``CHJ_FORMAL_FSN_W``           16       5        ``ftq_ptrs``, ``ftq``, ``corr``
``CHJ_FORMAL_POT_ENTRIES``     32       4        ``corr.sby``, all but ``bmc``
``CHJ_FORMAL_POT_INSTANCES``   8        2        ``corr.sby``, all but ``bmc``
``CHJ_FORMAL_PBT_ENTRIES``     32       4        ``corr.sby``, all but ``bmc``
=============================  =======  =======  ==============================================

``CREDIT_MIN`` is the 45% share of the window rounded up, ``(45 * CREDIT_WINDOW + 99) / 100``,
which gives 15 of 32 and exactly 9 of 20. A window of 20 is the shortest that leaves the two
threads' floors the same slack as at 32, two cycles (``CREDIT_WINDOW - 2 * CREDIT_MIN``), so the
floor sits one below half the window and the hold bound (``CREDIT_MIN + 1``) at half, as 15 and
16 do at 32. Every shorter window rounds the share up to within one cycle of half the window or
past it, which would be a different rule.

The other reduced sizes keep every case that the properties depend on. An FTQ of 8 fills (a
share of 4 in the shared modes), the FSN of 5 bits wraps every 32 blocks, and the pointer range
checks still split an FSN into an index part (3 bits) and a high part (2 bits). In the
correspondence proof an FTQ of 4 keeps a squash span below the FSN low part (3 bits), the FSN
quarters hold 8 numbers each so that the scrub and the wraparound are reached, a list of two
instances holds ``L[0]`` and ``L[1]`` and loses its oldest instance on a push, and the POT and
PBT keep two entries per thread in partitioned mode. The FSN rule does not read the targets, so
this proof cuts the PBT target arrays out: ``chj_ram_1r1w`` is read as a blackbox whose outputs
are left free, and the target comparison (``ap_target``) is left out under
``CHJ_FORMAL_CUT_TARGETS``. The full-size bounded run keeps both.

The arbiter checker forms ``pred_ok`` from two inputs of ``chj_smt_arb`` that carry the rules of
"Slot arbitration" in the architecture document:

=====================  ====  =====================================================================
Input                  Bits  How the checker reads it
=====================  ====  =====================================================================
``i_pipe_inflight``    2x2   The thread's valid blocks in s1 and s2, 0 to 2 (assumed). It is added
                             to the occupancy for the share rule and to the live return-stack
                             entries for the limit of 30
``i_walk_charge``      2x1   A clean walk cycle. Both bits are equal (assumed), the cycle is
                             charged to both threads, and no thread predicts or has a write or
                             walk request in it. A mode change takes effect only in the cycle
                             after one
=====================  ====  =====================================================================

.. list-table::
   :header-rows: 1
   :widths: 16 34 26 24

   * - Proof
     - What it states
     - Assumptions
     - Size and result
   * - ``prims.sby``
     - ``chj_prio_enc``: the lowest request wins, and the index and one-hot outputs name it
     - None
     - Widths 8 and 5. Proved (abc pdr), under 1 s each
   * - ``hist.sby``
     - ``chj_hist``: after a repair, the thread's pointer, path history and folds are 0 (clear),
       the checkpoint's (restore), or the checkpoint's with the conditionals below k, the
       redirect's bit and its path bits applied (mispredict, folds compared where no bit is
       added). The first s0 update after a clear leaves exactly its own bits, so every buffer bit
       that leaves a window then is 0
     - The repaired thread has no s0 or s2 block in the repair cycle, only a mispredict applies
       its slot, a checkpoint holds at most two conditionals in slot order and a repair is never
       past the second
     - Full size. Proved by induction at depth 3, 6 s
   * - ``ras.sby``
     - ``chj_ras``: after a repair, the allocation pointer, depth and top are the checkpoint's
       with the push or pop of a call or return at k applied, and the top flag is never set
       unless the checkpoint's was or a push set it (a pop's top comes from the link and is not
       compared)
     - As for the history
     - Full size. Proved by induction at depth 3, 2 s
   * - ``smt_arb.sby``
     - ``chj_smt_arb``: in single-thread and shared mode, a thread that wants in every cycle of a
       window (32 cycles) is charged at least ``CREDIT_MIN`` of them (15), and no thread wants for
       a window without a charge. ``want`` is formed from the arbiter's inputs by the rules of
       "Slot arbitration", hold rule included. Lemmas: the arbiter's charge history, credit
       counts, second-cycle and tie registers equal the checker's, every cycle of a thread's
       current run of wanting cycles is charged to one thread or both, the thread misses at most
       ``CREDIT_WINDOW - CREDIT_MIN`` of the first window of its run and one fewer before the
       second cycle of the other thread's two-cycle slot, and its cycles without a charge end
       its run, are all missed, and never outlast a clean walk
     - The cycle owner toggles from 0 after reset, the mode changes only at the end of a clean
       walk, which charges both threads and has no request, a thread has at most two blocks in
       s1 and s2, a write request has a non-empty queue and no walk request, a selective walk
       disables prediction, and the head's slot length holds while the head stays
     - ``prove_small``: window 20, floor 9. Proved by induction at depth 4 (smtbmc yices), 9 s,
       ``make formal``. ``bmc``: full size, bounded at depth 30 with no counterexample (abc
       bmc3), 338 s, ``make formal-long`` on ``97955b0``. This depth checks the lemmas but not the floor
       and the progress rule, which need a run of 32 cycles after reset (depth 34). A run to
       depth 34 passed depth 32 after 1,937 s and was cut off at 2,400 s
   * - ``ftq_ptrs.sby``
     - ``chj_ftq_ptrs``: head, tail and occupancy equal a shadow model of retire and redirects,
       each retire record and redirect is accepted exactly when the specification accepts it
       (in flight, at the head, slot order, range check, winner of two redirects), and issue
       stays between head and tail. Lemmas: the open head block and its last retired slot equal
       the checker's, and a pending replay lies between issue and tail, with its skip flag set
       only while it is pending
     - The share is the whole queue or ``FTQ_SHARE_SMT`` and changes only with the queue empty,
       a block is written only below the share, thread 0 is enabled, the kind is one of three,
       and a thread is chosen for the cache only when cache-ready
     - Thread 0. ``prove_small``: FTQ of 8, FSN of 5 bits. Proved by induction at depth 3
       (smtbmc yices), 9 s, ``make formal``. ``bmc``: full size, bounded at depth 24 with no
       counterexample (abc bmc3), 214 s, ``make formal-long`` on ``97955b0``
   * - ``ftq.sby``
     - ``chj_ftq``: a freely chosen block written at the tail is transferred to the instruction
       cache with its own window, its start slot (or a later one after a replay at the block),
       and the end and length that it held in the cycle before it was first presented, which
       stay unchanged until it is transferred (its own end, or that of a truncation), and its
       retire records carry its own metadata and start slot, its redirect flag and slot, and
       one block end. No block of its thread that is older is transferred after it, and it is
       not transferred again, unless a replay at or before that block came after its transfer.
       No younger block of its thread is transferred before it was sent once, unless a redirect
       or retire removed it. A mispredict before it or a start of its thread releases it.
       Lemmas: both threads' pointers, pending replays and tail-row copies agree as in
       ``ftq_ptrs.sby``, a held truncation lies in its thread's half, and every output stage
       holds a block of its own thread that lies before the issue pointer, at its entry, with a
       held request of the same FSN. While the tracked block is in flight, and in the cycle of
       its block-end training record, its entry flops, held truncation and the rows of its
       entry in the three arrays hold its start slot, end and payload. A mispredict at it clears
       the histories exactly when a clear of its thread was presented since its write (also in
       the cycle of the mispredict) or it is an execute context change, its clear mark says
       whether such a clear came, and a clear follows a mispredict or start of its thread. A stage that holds it
       presents it as first shown, a pending replay of it is at or after its start slot, and
       the thread's issue pointer and presented block agree with the checker's sent, rewound,
       replayed and redirected flags
     - The mode is held, a block is written only below the share and never in the cycle of its
       thread's mispredict or start or the next, its end slot is not below its start slot, only thread 0
       predicts in single-thread mode, the kind is one of three, the cycle owner toggles, and
       the cache-slot choice follows "Issue to the instruction cache". A block-end record of an
       in-flight block arrives only when the block has nothing more to send (the interface
       rule that a block is retired only after it was fetched): it lies before the issue
       pointer, no stage holds it, and no replay of it is pending unless a mispredict below the
       replay slot dropped the rest of it. The rule is stated on these registers of the FTQ,
       which follow the transfers and replays at the ports
     - FTQ of 8, FSN of 5 bits. Proved by induction (smtbmc bitwuzla) in eleven step tasks,
       ``step_fetch`` to ``step_marks``, ``make formal``. Each task checks one of the eleven
       properties and lemmas in a cycle whose previous cycle satisfied all eleven, so they
       together are the induction step of their conjunction at depth 1, and the first cycle is
       in reset, where every property holds. The checker states them as immediate assertions
       under ``FORMAL`` for this. The ten took 4 s to 10 s each in the release run. With the
       eleventh, each took 3 s to 13 s in one run on a shared machine, two proof files at a time. On an earlier form of the lemmas they took 687 s with yices, and the whole
       conjunction in one run gave no answer within 10 minutes at depth 1 or 2. ``cover`` (smtbmc yices, 5 s, ``make
       formal``): the tracked block's transfer, its transfer after a truncation and after a
       replay, its block-end record, and a mispredict at it that clears only for its mark are
       reached under the assumptions by depth 5.
       ``bmc``: full size (abc bmc3), ``make formal-long``. On the release commit ``97955b0``
       the target cut it off undecided at its cut-off of that commit (1,800 s), after depth 6
       (frames 0 to 5 in 1,020 s). Run again alone through ``dv/formal/run_formal.sh`` with
       ``FORMAL_TIMEOUT=9000``, it was bounded at depth 7 with no counterexample in 2,151 s, and
       ``make formal-long`` now allows each proof 3,600 s. Their SVA forms pass in every top-level and
       program test of the harness (71 and 42 lines on ``97955b0``). On commit ``d8f4118``, whose
       FTQ sets the history clear in its repairs and whose checker holds the eleventh property
       (``marks_ok``), the ``bmc`` task was run again alone through ``dv/formal/run_formal.sh``
       with ``FORMAL_TIMEOUT=3600``, while gate-level replays and other runs shared the machine.
       It was bounded at depth 7 with no counterexample in 2,156 s (frames 0 to 5 in 835 s, frame
       6 in a further 1,272 s). The other three proofs of ``make formal-long`` were not run on
       that commit
   * - ``corr.sby``
     - ``chj_corr``: a result that the s2 check uses has its PBT entry in the block's context and
       thread, and the FSN of the newest fetched instance of its O in that context, or of the
       one before it for lookahead (``ap_recent``). The instances are those of a list that the
       checker keeps for one POT entry, chosen freely in reset, from the entry's allocation on.
       A block written into the FTQ whose window holds O between its start and end slots enters
       at the front, a mispredict or start of the entry's thread removes the instances that the
       redirect table of the architecture document names (the FSN distances formed in full),
       the older ones moving up, and the scrub clears instances in place. The block's own FSN
       goes in front when O lies in the block before its jalr. Because the entry is chosen
       freely and a used result always has a POT entry for its O (``ap_use``), this covers every
       use. Lemmas: every valid instance of
       the tracked entry equals the checker's instance at its place (``ap_shadow``). The check
       uses a result only when the PBT entry of the block's jalr hits with the block's context
       and a confidence at or above the threshold, ``pce_en`` is set, and its FSN equals
       ``L[0]`` of the POT list of its O in the block's context (simple) or ``L[1]`` with
       ``lookahead_en`` set and the simple result not usable (lookahead), the list taken after
       the block's own push (``ap_use``), and the result's target is the one given
       (``ap_target``), with the PBT and POT of the start of the cycle. The s2 registers of a
       block that is written into the FTQ, corrected for the writes of its s1 cycle, equal its
       PBT entry's hit, confidence and results and the first two instances of each result's POT
       list at the start of s2 (``ap_s2_*``). The POT keys stay unique, so that each O has one
       list. In every list of a valid entry the valid instances come first, newest first, each
       before the tail of the entry's thread and outside the part of the tail's quarter that
       the tail has not reached yet (``chj_corr_list_check`` on ``chj_corr_pot``)
     - The mode is one of three and held, a context carries its thread, the pushed block takes
       the tail FSN and is the block that was in s1, a clean walk and a thread's flop clear meet
       no block of the thread in s1 or s2, a mispredict or replay is at an in-flight FSN, a
       mispredict or start discards the thread's pipeline, the tail moves as the FTQ moves it,
       the head moves by at most two and never past the tail, a thread holds at most the whole
       queue, and only thread 0 predicts in single-thread mode
     - FTQ of 4, FSN of 5 bits, POT of 4 entries of 2 instances, PBT of 4 entries, target arrays
       cut out. Proved by induction at depth 2 (smtbmc bitwuzla) in five tasks: ``prove_tables``
       5 s, ``prove_stage`` 5 s, ``prove_shadow`` 5 s, ``prove_use`` 2 s and ``prove_recent``
       3 s. ``cover_small`` reached every cover within depth 10 in 5 s. All six run in ``make
       formal``. Before the split, the step of the whole proof with yices gave no answer in 19
       minutes. The proofs show that a used result is right. They do not show that a result is
       used whenever it should be, because a list that loses an instance still passes them, so
       that is left to the testbenches and the harness. ``bmc``: full size, bounded at depth 4
       with no counterexample (abc bmc3), 290 s, ``make formal-long`` on ``97955b0``. Depth 4 is the first at
       which a result can be used (reset, a completion, the block in s1, its check in s2). The
       same tasks were also run at full size by induction at depth 2 outside the make targets.
       With the table and stage lemmas assumed and ``ap_target`` left out, ``ap_use`` was proved
       (563 s). The steps of ``prove_stage``, ``prove_shadow`` and ``prove_recent`` gave no answer
       in 20 minutes and that of ``prove_tables`` in 25 minutes. ``ap_target`` at full size would
       also need lemmas that tie the target arrays to the PBT's copy of the targets, which are
       not written

Coverage
--------

``make coverage`` (outside CI) builds every testbench again with Verilator's line and toggle
coverage (``--coverage-line --coverage-toggle``) in ``$(BUILD)/coverage`` and runs ``test-prims``,
``test-ftq``, ``test-hist``, ``test-ras``, ``test-corr``, ``test-btb``, ``test-top`` and
``test-programs`` there (``COVERAGE_TESTS``). Each run writes its own coverage file (the unit
testbenches and the harness write theirs where ``CHJ_COVERAGE_DIR`` points),
``verilator_coverage --write`` merges them, and ``dv/scripts/coverage_report.py`` prints the figures
of each RTL file. Verilator counts line points (blocks and the arms of ``case`` and
``if``/``else if`` chains) and branch points (the two arms of an ``if`` with an ``else``, and of a
``?:``). The report merges the points of every instance and testbench by source position. Assertion
code does not count. The report leaves out every point whose source line holds an assertion, a
property or sequence, or an assertion's action (``assert``, ``assume``, ``cover``, ``property``,
``sequence``, ``$error``, ``$fatal``, ``$warning``, ``$info``), and every point between
```ifndef SYNTHESIS`` and its ```endif``, where the RTL keeps the shadow models and counters that
only its assertions read. It also leaves out the points that the table of unreachable points below
lists, each matched by file, point and source line, so that a line-number change does not lose it.
The target is 90% of the remaining line points and 90% of the remaining branch points of every file.
``make coverage`` fails when a file misses it, when a missed point is not in the table, when a row
of the table matches no missed point, when a file of ``rtl/chj_bpu.f`` (packages aside) has no point
in any run, when a coverage file holds a line it cannot parse, when a group of runs (primitives, the
FTQ, history, return-stack, correspondence and BTB testbenches, the harness) wrote no coverage file or
the harness wrote a number of files other than the number of its runs, and when any test fails.
Toggles are reported without a target.

The harness also counts functional bins (``dv/harness/chj_func_cov.cpp``) from the ports and
from the reference model's events and state, prints them as ``fcov:`` lines at the end of each
run, and ``dv/scripts/func_coverage.py`` sums them over the logs of ``make coverage``. The chain
abort causes are inferred from the redirect or walk of the thread in the abort cycle or the cycle
before, and the wait outcomes from the wait's length and the redirects around its end, because
neither cause is visible at the ports.

The release figures below come from one whole ``make coverage`` run on commit ``97955b0``.
It ran the 12 primitive and RAM cases, every unit testbench case (15 FTQ, 10 history, 14
return-stack, 13 correspondence and 9 BTB runs), the 71 lines of ``dv/tests/top_tests.txt`` and
the 42 lines of ``dv/tests/program_tests.txt``, 186 runs that each wrote one coverage file. Every
test passed, and the target ended with status 0. The run took 24 minutes 46 seconds of wall time
on a machine that ran synthesis, formal proofs and gate-level replays beside it.

``func_coverage.py`` summed the ``fcov:`` lines of the run's 113 harness runs (the 71 top-level
and 42 program lines, design against model). Of the 349 bins, 345 were hit, and the four that no
run hit are the four rows of the table of bins that no test can hit. ``func_coverage.py`` fails on
a bin that no run hit unless that table lists it, and on a row of that table whose bin was hit.
Where a result below names the runs that hit a bin, it counts the logs of this run whose ``fcov:``
line for the bin is above 0. "The tests before ``wrap_edge``" are the first 62 lines of
``dv/tests/top_tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Bins
     - Result
   * - Redirect kind by source, thread and mode (4 x 2 x 3)
     - 20 of 24 hit. The four bins of thread 1 in single-thread mode cannot be hit, because the
       block drops every thread 1 redirect in that mode
   * - Mispredict at each slot (16) and of each branch type (7)
     - All hit
   * - Override by L0 hit and miss, and by each field of the prediction that differs (7)
     - All hit
   * - Each of the six mode changes with blocks in flight when the quiesce began
     - All hit
   * - FLUSH kinds 1 to 4 accepted in each mode, accepted during a walk, refused during a mode
       change
     - All hit
   * - Chain launch, completion, no translation, unknown tag, reset with loads outstanding, abort
       by mispredict, replay, start, walk and the FSN scrub
     - All hit. The abort by the scrub (no redirect or walk of the thread around it,
       ``chain.abort.other``) is hit only by ``chain_scrub_abort``, ``chain_scrub`` and
       ``scrub_tail_parked``
   * - Waits in s2 ended by a result, by the limit, and by a redirect
     - All hit
   * - FSN wraparound of the tail with a live PBT result and with a live POT instance of the thread
     - Both hit, each in five runs: the three ``wrap_edge`` tests, ``jalr_two_calls`` and the
       program test ``vcall_list_long_wrap`` (26 and 482 times)
   * - Return stacks: committed overflow and underflow, live limit, a repair that leaves no live
       top with a depth above 0 (taken for a repair across the bottom)
     - All hit
   * - TAGE provider T1 to T6, no provider, alternate used, ITTAGE provider T1 to T4 and none
     - All hit
   * - 15-of-32 credit floor reached by each thread
     - Both hit
   * - Redirects out of range by kind (predecode mispredict, execute mispredict, replay), each
       with an FSN not in flight and with a slot outside its block (``redirect.range.*``)
     - All hit
   * - Two in-range redirects of one thread in one cycle won by the predecode redirect, by the
       execute redirect, and by an execute start (``redirect.two.*``)
     - All hit
   * - A replay accepted while its thread's request presented at the start of the cycle is at or
       after the replay's FSN (``replay.past_presented``)
     - Hit
   * - Two block-end records accepted in one cycle, of one thread and of both threads
       (``retire.two_block_ends.*``)
     - Both hit
   * - A thread's FTQ share full at the start of a cycle while its registered stall hint is high,
       per thread (``ftq.full_stalled.*``)
     - Both hit
   * - Contested prediction slots decided by urgency, by the stall hints and by alternation, and
       contested cache slots (``arb.contest.*``, ``cache.contest``)
     - All hit
   * - Training writes in one-cycle slots, in two-cycle slots and in partitioned two-cycle slots,
       writes holding a BTB write, a BTB invalidation, a bimodal row, TAGE and ITTAGE, an update
       queue at its 4 entries and a dropped update (``train.*``)
     - All hit
   * - Start redirects accepted during a clean walk, during a selective walk of the thread and
       during a quiesce (``start.during_*``)
     - All hit
   * - PSLVERR by cause: unaligned offset, unmapped offset, counter write, write to ID or STATUS,
       CTRL with ``mode_req`` 3, CTRL mode change during a quiesce, FLUSH of a reserved kind,
       during a quiesce, in the reset walk, of thread 1 in single-thread mode, of a walking thread,
       and kind 3 with privilege 2 (``pslverr.*``)
     - All hit
   * - A redirect of T that meets a position of T on the other side of the FSN wraparound, with
       both in flight, by structure (FTQ, snoops in P0, P1 and P2, chains, PBT results, POT
       instances), by whether the rule drops or keeps it, in each mode, and a chain, PBT result or
       POT instance out of flight while T's range wraps (``squash_wrap.*``). A redirect at 0xFFFF
       with a position at 0x0000, or at 0x0000 with one at 0xFFFF (``squash_edge.*``)
     - All hit. The ``squash_edge.*`` bins come only from the three ``wrap_edge`` tests, each of
       which hits all 14. Each ``squash_wrap.*`` bin comes from the ``wrap_edge`` test of its mode,
       and the program test ``vcall_list_long_wrap`` also hits seven of the single-thread bins (a
       chain, a PBT result and a POT instance kept or out of flight, and an FTQ block kept)
   * - Address generator grants: two in one cycle in each mode, to both threads, a response step
       beside a chain, a third candidate left waiting, and a wanting chain passed over for a later
       one (``pce.grant.*``)
     - All hit by the tests before ``wrap_edge``
   * - Learning requests taken in one cycle: two of the snoop lanes, a snoop and a retire request
       (also of two threads) and two retire requests, each in one dependence set or in two, and a
       filtered or dropped request beside a pushed one (``learn.*``)
     - All hit. Two retire requests in one cycle come only from ``wrap_edge_shared``,
       ``wrap_edge_part`` and the two ``learn_same_set`` lines, and two in one set only from
       ``learn_same_set`` with seed 531. A snoop and a retire request in one set come from
       ``learn_same_set`` with seed 532 and from 12 program tests, and from no other top-level
       test
   * - Training records of two blocks in one cycle, in one BTB set or in two in each mode, and of
       both threads (``train.two_blocks.*``)
     - All hit by the tests before ``wrap_edge``
   * - Two use-alternate steps in one cycle of one context or of two, opposite steps of one
       context, and opposite steps from a counter at 0 or 15, where the lane order decides the
       result (``tage.use_alt.two_lanes.*``)
     - All hit by ``use_alt_two_lanes``. The other top-level tests hit only one context (25
       times) and opposite steps (3 times), and the program test ``nested_loops`` hits one
       context, opposite steps and a counter at a bound, so two contexts come only from
       ``use_alt_two_lanes``
   * - Blocks entering s2 with several BTB ends: a jalr as the first of two or of three
       unconditional hits, after a conditional, behind another unconditional hit, at the slot of
       another way, below the start slot, and a first jalr whose PBT entry holds a result, or
       beside another jalr hit, later or below the start slot, whose entry holds one
       (``btb.ends.*``)
     - All hit. Of the top-level tests only ``jalr_two_calls`` hits the two bins of another jalr
       with a result, and 15 program tests hit both
   * - Lowest-index allocations at the top of their range: the last L0 entry, the last of each
       half and the first of thread 1's half in partitioned mode, chain entry 7, three launches in
       one cycle, launches on both sides of a busy entry, and the last POT entry, and the last of
       each half in partitioned mode (``prio.*``)
     - All hit. The three POT bins come only from ``pot_fill``, the others from the tests before
       ``wrap_edge``
   * - The hold of two-cycle requests: held cycles of each thread, registered stall hint edges of
       either thread in the first held cycle and in the first cycle after a hold, and in the first
       and second cycle of a two-cycle slot, of the slot's own thread and of the other
       (``arb.hold.*``, ``arb.two_cycle.*``)
     - All hit by the tests before ``wrap_edge``
   * - Overrides and waits in s2 in shared and partitioned mode, and what meets them: a
       prediction grant of the own or the other thread in the same cycle, a repair or a redirect
       of the other thread, a redirect of either thread or a squash of the other in the next
       cycle, a full FTQ share, a quiesce, the first squash after a change between shared and
       partitioned mode, and overrides to a pre-computed target or with two history bits
       (``squash.*``)
     - All hit, and ``hist_squash_mix`` hits every one. The two bins of the first wait after a
       mode change and ``squash.wait.own_redirect_next.pd`` come from no other run

The rows from the redirects out of range to the PSLVERR causes come from ``ObserveControl`` in
``chj_func_cov.cpp``, which reads the inputs, the outputs, the model's events and the model's state
at the start of the cycle (pointers, presented requests, credits, registered stall hints, the head
of each update queue). The rule that decided a contest is taken from the credits and hints at the
start of the cycle in the order of the arbitration rules, and the cause of a PSLVERR from the
inputs of the first access cycle and the state at its start, in the order of the interface
document's tables. The rows from the redirects across the FSN wraparound to the hold of two-cycle
requests come from ``ObservePaths``, which keeps the model's state at the start of each cycle
(pointers, contexts, the snoops of P0, P1 and P2, chains, PBT and POT, pending learning requests,
training-stage records, L0 valid bits, hold and stall state) and compares it with the state and
events at its end. The last row comes from ``ObserveSquash``, which takes an s2 block that no
redirect squashed and that was not written as a wait, because a wait is the only other squash of
s2.

The RTL figures below leave out the points of assertion code and the unreachable points of the
table after them ("Left out" counts both). Every file meets the target. The run reported 0 missed points that the
table of unreachable points does not list and 0 stale exclusions, so every row of that table
matched a missed point. A row matches every missed point of its file, kind and source text, so the
17 rows matched 19 points: the row of ``chj_ftq.sv`` matches two (lines 62 and 72), and the
``if (taken) begin`` row of ``chj_train_lane.sv`` two. ``coverage_report.py`` prints no row for
``chj_ram_pkg.sv``, because every point of that file is unreachable. Its row below is taken from
the report's list of missed points that the table lists, and the All files row counts its 7 points.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 20 10

   * - RTL file
     - Line points
     - Branch points
     - Toggles
     - Left out
   * - ``rtl/chj_bpu_top.sv``
     - 10 of 10 (100.0%)
     - 2 of 2 (100.0%)
     - 10,945 of 13,332 (82.1%)
     - 0
   * - ``rtl/common/chj_clear_check.sv``
     - none
     - none
     - 686 of 688 (99.7%)
     - 11
   * - ``rtl/common/chj_prio_enc.sv``
     - 3 of 3 (100.0%)
     - 2 of 2 (100.0%)
     - 40 of 40 (100.0%)
     - 0
   * - ``rtl/core/chj_apb_regs.sv``
     - 19 of 19 (100.0%)
     - 34 of 34 (100.0%)
     - 1,170 of 1,388 (84.3%)
     - 0
   * - ``rtl/core/chj_btb.sv``
     - 50 of 50 (100.0%)
     - 26 of 26 (100.0%)
     - 4,880 of 5,284 (92.4%)
     - 23
   * - ``rtl/core/chj_corr.sv``
     - 7 of 7 (100.0%)
     - 16 of 16 (100.0%)
     - 3,089 of 3,596 (85.9%)
     - 0
   * - ``rtl/core/chj_corr_check.sv``
     - 29 of 29 (100.0%)
     - 42 of 42 (100.0%)
     - 2,679 of 3,182 (84.2%)
     - 20
   * - ``rtl/core/chj_corr_pbt.sv``
     - 19 of 19 (100.0%)
     - 38 of 38 (100.0%)
     - 2,708 of 2,878 (94.1%)
     - 12
   * - ``rtl/core/chj_corr_pot.sv``
     - 22 of 22 (100.0%)
     - 28 of 28 (100.0%)
     - 3,264 of 3,346 (97.5%)
     - 0
   * - ``rtl/core/chj_dep_learn.sv``
     - 27 of 27 (100.0%)
     - 16 of 16 (100.0%)
     - 756 of 936 (80.8%)
     - 0
   * - ``rtl/core/chj_dep_pred.sv``
     - 4 of 4 (100.0%)
     - none
     - 1,311 of 1,702 (77.0%)
     - 0
   * - ``rtl/core/chj_dep_table.sv``
     - 49 of 49 (100.0%)
     - 32 of 32 (100.0%)
     - 3,833 of 4,018 (95.4%)
     - 0
   * - ``rtl/core/chj_dep_window.sv``
     - 53 of 53 (100.0%)
     - 22 of 22 (100.0%)
     - 1,889 of 2,250 (84.0%)
     - 0
   * - ``rtl/core/chj_ftq.sv``
     - 35 of 35 (100.0%)
     - 30 of 30 (100.0%)
     - 3,585 of 3,936 (91.1%)
     - 9
   * - ``rtl/core/chj_ftq_entries.sv``
     - 38 of 38 (100.0%)
     - 40 of 40 (100.0%)
     - 3,384 of 3,384 (100.0%)
     - 0
   * - ``rtl/core/chj_ftq_issue.sv``
     - 15 of 15 (100.0%)
     - 28 of 28 (100.0%)
     - 2,204 of 2,204 (100.0%)
     - 0
   * - ``rtl/core/chj_ftq_ptrs.sv``
     - 19 of 19 (100.0%)
     - 34 of 34 (100.0%)
     - 1,712 of 1,734 (98.7%)
     - 0
   * - ``rtl/core/chj_ftq_retire.sv``
     - 14 of 14 (100.0%)
     - 12 of 12 (100.0%)
     - 1,090 of 1,096 (99.5%)
     - 4
   * - ``rtl/core/chj_hist.sv``
     - 34 of 34 (100.0%)
     - 27 of 27 (100.0%)
     - 2,198 of 2,202 (99.8%)
     - 52
   * - ``rtl/core/chj_iso_ctrl.sv``
     - 45 of 45 (100.0%)
     - 52 of 52 (100.0%)
     - 2,098 of 2,180 (96.2%)
     - 1
   * - ``rtl/core/chj_ittage.sv``
     - 23 of 23 (100.0%)
     - 14 of 14 (100.0%)
     - 2,590 of 2,690 (96.3%)
     - 0
   * - ``rtl/core/chj_l0_btb.sv``
     - 20 of 20 (100.0%)
     - 18 of 18 (100.0%)
     - 2,307 of 2,376 (97.1%)
     - 5
   * - ``rtl/core/chj_pce.sv``
     - 58 of 58 (100.0%)
     - 50 of 50 (100.0%)
     - 2,854 of 3,318 (86.0%)
     - 0
   * - ``rtl/core/chj_pce_launch.sv``
     - 32 of 32 (100.0%)
     - 16 of 16 (100.0%)
     - 1,065 of 1,298 (82.0%)
     - 0
   * - ``rtl/core/chj_pce_port.sv``
     - 37 of 37 (100.0%)
     - 30 of 30 (100.0%)
     - 1,500 of 1,548 (96.9%)
     - 0
   * - ``rtl/core/chj_pce_stride.sv``
     - 48 of 48 (100.0%)
     - 21 of 21 (100.0%)
     - 2,695 of 2,764 (97.5%)
     - 4
   * - ``rtl/core/chj_pred_pipe.sv``
     - 39 of 39 (100.0%)
     - 46 of 46 (100.0%)
     - 7,796 of 8,322 (93.7%)
     - 0
   * - ``rtl/core/chj_ras.sv``
     - 52 of 52 (100.0%)
     - 56 of 56 (100.0%)
     - 4,289 of 4,292 (99.9%)
     - 4
   * - ``rtl/core/chj_smt_arb.sv``
     - 45 of 45 (100.0%)
     - 50 of 50 (100.0%)
     - 715 of 1,062 (67.3%)
     - 9
   * - ``rtl/core/chj_tage.sv``
     - 49 of 49 (100.0%)
     - 37 of 37 (100.0%)
     - 2,892 of 3,060 (94.5%)
     - 1
   * - ``rtl/core/chj_train.sv``
     - 44 of 44 (100.0%)
     - 46 of 46 (100.0%)
     - 1,907 of 2,154 (88.5%)
     - 0
   * - ``rtl/core/chj_train_lane.sv``
     - 22 of 22 (100.0%)
     - 60 of 60 (100.0%)
     - 30 of 30 (100.0%)
     - 4
   * - ``rtl/core/chj_train_queue.sv``
     - 19 of 19 (100.0%)
     - 16 of 16 (100.0%)
     - 234 of 234 (100.0%)
     - 0
   * - ``rtl/core/chj_train_write.sv``
     - 22 of 22 (100.0%)
     - 18 of 18 (100.0%)
     - 1,415 of 1,460 (96.9%)
     - 0
   * - ``rtl/core/chj_walk_step.sv``
     - 7 of 7 (100.0%)
     - 10 of 10 (100.0%)
     - 230 of 248 (92.7%)
     - 0
   * - ``rtl/mem/chj_ram_1p.sv``
     - 3 of 3 (100.0%)
     - 8 of 8 (100.0%)
     - 4,444 of 4,484 (99.1%)
     - 0
   * - ``rtl/mem/chj_ram_1r1w.sv``
     - 3 of 3 (100.0%)
     - 8 of 8 (100.0%)
     - 4,258 of 4,378 (97.3%)
     - 0
   * - ``rtl/mem/chj_ram_pkg.sv``
     - none
     - none
     - none
     - 7
   * - All files
     - 1,015 of 1,015 (100.0%)
     - 985 of 985 (100.0%)
     - 94,742 of 103,094 (91.9%)
     - 166


Since the release, five RTL files have changed: the history clear in ``chj_hist.sv``, the clear
marks in ``chj_ftq.sv`` and ``chj_ftq_entries.sv``, the reuse walk under quiesce, the epoch step,
the context change on an ASID map miss and the replay rule in ``chj_iso_ctrl.sv``, and two
assertion guards in ``chj_train_write.sv``. One whole run of
``make coverage VERILATOR_JOBS=3`` was made on commit ``234cf67``, whose RTL is that of ``5f75ff6``.
It took 33 minutes 58 seconds of wall time, 21 minutes of which went to building the coverage
harness, on a machine that a synthesis run and other builds shared. It ran the 12 primitive and RAM
cases, 15 FTQ, 11 history, 14 return-stack, 13 correspondence and 9 BTB runs, the 93 lines of
``dv/tests/top_tests.txt`` and the 42 lines of ``dv/tests/program_tests.txt``, 209 runs that each
wrote one coverage file. Every test passed, and the target ended with status 0.

Every file met the target again. The run reported 0 missed points that the table of unreachable
points does not list and 0 stale exclusions, and the 17 rows matched 19 points, as in the release
run. The changed files gave these figures:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 20 10

   * - RTL file
     - Line points
     - Branch points
     - Toggles
     - Left out
   * - ``rtl/core/chj_ftq.sv``
     - 37 of 37 (100.0%)
     - 30 of 30 (100.0%)
     - 3,671 of 4,016 (91.4%)
     - 18
   * - ``rtl/core/chj_ftq_entries.sv``
     - 45 of 45 (100.0%)
     - 48 of 48 (100.0%)
     - 3,782 of 3,782 (100.0%)
     - 0
   * - ``rtl/core/chj_hist.sv``
     - 37 of 37 (100.0%)
     - 27 of 27 (100.0%)
     - 2,203 of 2,206 (99.9%)
     - 53
   * - ``rtl/core/chj_iso_ctrl.sv``
     - 50 of 50 (100.0%)
     - 56 of 56 (100.0%)
     - 2,206 of 2,228 (99.0%)
     - 8
   * - ``rtl/core/chj_train_write.sv``
     - 22 of 22 (100.0%)
     - 18 of 18 (100.0%)
     - 1,458 of 1,460 (99.9%)
     - 0
   * - All files
     - 1,032 of 1,032 (100.0%)
     - 997 of 997 (100.0%)
     - 95,919 of 103,624 (92.6%)
     - 183

The 17 new line points and 12 new branch points all lie in these files and were all hit. The
left-out counts of ``chj_ftq.sv``, ``chj_hist.sv`` and ``chj_iso_ctrl.sv`` grew by 9, 1 and 7
because the clear counters of the FTQ, the shadow clear of the history unit and the epoch step
counters of the isolation control sit between ```ifndef SYNTHESIS`` and ```endif``, where only
assertions read them. Every bit of the new clear and mark signals toggled both ways
(``repair_clear``, ``repair_mark`` and ``repair_ctx_change_r`` in ``chj_ftq.sv``, ``entry_mark_r``
and ``o_trunc_mark`` in ``chj_ftq_entries.sv``, ``clear`` in ``chj_hist.sv``, and ``epoch_step``
and ``epoch_stepped_r`` in ``chj_iso_ctrl.sv``). Every other file kept its release line and branch
points, all hit, and no file's toggle figure fell.

``func_coverage.py`` summed the ``fcov:`` lines of the 135 harness runs (93 top-level and 42
program lines) to 344 of 348 bins hit, and the four that no run hit are the four rows of the table
of bins that no test can hit. The harness names 343 bins at the start of every run, and 339 of them
were hit. It adds a bin ``mode_change.<from>_to_<to>.idle`` the first time a mode change starts with
no block in flight, and no row of the bin table above counts these. This run hit five of the six,
because no mode change from shared to single-thread mode started idle. The bin code is the same as
in the release, so the release's 349 bins were the same 343 and all six idle bins, and the one bin
fewer is the whole difference between the two runs.


The table below lists each point that no test can reach, with its reason. An arm that holds only
a ``return`` is listed because Verilator never counts it, although the tests take it.

.. list-table:: Coverage points that no test can reach
   :name: coverage-exclusions
   :header-rows: 1
   :widths: 22 12 26 40

   * - RTL file
     - Point
     - Source line
     - Reason
   * - ``rtl/core/chj_ftq.sv``
     - branch if
     - ``if (mode == MODE_SINGLE) begin``
     - The arm holds only a ``return``, and Verilator 5.052 never counts such an arm: in a small module whose function takes it in half of its calls, the arm reads 0. The arm is taken in the tests, and the other arm of the same ``if`` is hit
   * - ``rtl/core/chj_hist.sv``
     - branch if
     - ``if (first_cond && second_cond && own_bit) begin``
     - A block ends at its second conditional, and a mispredict slot lies within its block, so no redirect lies after both conditionals of a checkpoint (architecture document, final prediction in s2)
   * - ``rtl/core/chj_hist.sv``
     - branch cond_then
     - ``second_cond ? repair.ckpt.cond_dir[1] : repair.taken;``
     - Needs the second conditional before the redirect slot without the first, but the first lies before the second. A block ends at its second conditional, and a mispredict slot lies within its block, so no redirect lies after both conditionals of a checkpoint (architecture document, final prediction in s2)
   * - ``rtl/core/chj_hist.sv``
     - branch cond_then
     - ``upd.dir[1] = (first_cond && second_cond) ? repair.ckpt.cond_dir[1] : repair.taken;``
     - A block ends at its second conditional, and a mispredict slot lies within its block, so no redirect lies after both conditionals of a checkpoint (architecture document, final prediction in s2)
   * - ``rtl/core/chj_iso_ctrl.sv``
     - line case
     - ``default: begin``
     - The mode-change state has three states in two bits. Reset sets it to idle and every transition goes to one of the three, so the fourth value never occurs
   * - ``rtl/core/chj_pce_stride.sv``
     - branch if
     - ``if (mode == MODE_PART) begin``
     - The arm holds only a ``return``, and Verilator 5.052 never counts such an arm: in a small module whose function takes it in half of its calls, the arm reads 0. The arm is taken in the tests, and the other arm of the same ``if`` is hit
   * - ``rtl/core/chj_tage.sv``
     - branch if
     - ``if (up) begin``
     - The arm holds only a ``return``, and Verilator 5.052 never counts such an arm. The function is called with ``up`` tied to 1 in every evaluation of the use-alternate step, and the other arm of the same ``if`` is hit
   * - ``rtl/core/chj_train_lane.sv``
     - branch if
     - ``if (taken) begin``
     - The arm holds only a ``return``, and Verilator 5.052 never counts such an arm: in a small module whose function takes it in half of its calls, the arm reads 0. The arm is taken in the tests, and the other arm of the same ``if`` is hit
   * - ``rtl/core/chj_train_lane.sv``
     - branch if
     - ``if (up) begin``
     - The arm holds only a ``return``, and Verilator 5.052 never counts such an arm: in a small module whose function takes it in half of its calls, the arm reads 0. The arm is taken in the tests, and the other arm of the same ``if`` is hit
   * - ``rtl/core/chj_train_lane.sv``
     - branch if
     - ``if (!rec.valid) begin``
     - The arm holds only a ``return``, and Verilator 5.052 never counts such an arm: in a small module whose function takes it in half of its calls, the arm reads 0. The arm is taken in the tests, and the other arm of the same ``if`` is hit
   * - ``rtl/mem/chj_ram_pkg.sv``
     - line block
     - ``function automatic int macro_tiles(int depth, int width, int macro_depth, int macro_width);``
     - Constant function of the RAM wrappers' parameters (the flop or macro choice and the macro shape). It is evaluated at elaboration and never runs in simulation, so its points are never counted
   * - ``rtl/mem/chj_ram_pkg.sv``
     - line block
     - ``function automatic ram_choice_t ram_choice(ram_kind_e kind, int depth, int width);``
     - Constant function of the RAM wrappers' parameters (the flop or macro choice and the macro shape). It is evaluated at elaboration and never runs in simulation, so its points are never counted
   * - ``rtl/mem/chj_ram_pkg.sv``
     - line block
     - ``for (int shape = 0; shape < shapes; shape++) begin``
     - Constant function of the RAM wrappers' parameters (the flop or macro choice and the macro shape). It is evaluated at elaboration and never runs in simulation, so its points are never counted
   * - ``rtl/mem/chj_ram_pkg.sv``
     - branch if
     - ``if (kind == RAM_1P) begin``
     - Constant function of the RAM wrappers' parameters (the flop or macro choice and the macro shape). It is evaluated at elaboration and never runs in simulation, so its points are never counted
   * - ``rtl/mem/chj_ram_pkg.sv``
     - branch else
     - ``if (kind == RAM_1P) begin``
     - Constant function of the RAM wrappers' parameters (the flop or macro choice and the macro shape). It is evaluated at elaboration and never runs in simulation, so its points are never counted
   * - ``rtl/mem/chj_ram_pkg.sv``
     - branch if
     - ``if (shape == 0 || shape_area < best_area``
     - Constant function of the RAM wrappers' parameters (the flop or macro choice and the macro shape). It is evaluated at elaboration and never runs in simulation, so its points are never counted
   * - ``rtl/mem/chj_ram_pkg.sv``
     - branch else
     - ``if (shape == 0 || shape_area < best_area``
     - Constant function of the RAM wrappers' parameters (the flop or macro choice and the macro shape). It is evaluated at elaboration and never runs in simulation, so its points are never counted

.. list-table:: Functional bins that no test can hit
   :name: functional-exclusions
   :header-rows: 1
   :widths: 34 66

   * - Bin
     - Reason
   * - ``redirect.pd_mispredict.t1.single``
     - A redirect of thread 1 in single-thread mode is dropped (interface document, error table), so it is never accepted
   * - ``redirect.ex_mispredict.t1.single``
     - A redirect of thread 1 in single-thread mode is dropped (interface document, error table), so it is never accepted
   * - ``redirect.ex_replay.t1.single``
     - A redirect of thread 1 in single-thread mode is dropped (interface document, error table), so it is never accepted
   * - ``redirect.ex_start.t1.single``
     - A redirect of thread 1 in single-thread mode is dropped (interface document, error table), so it is never accepted

Make targets
------------

======================  ===========================================================================
Target                  What it runs
======================  ===========================================================================
``make lint``           Verilator ``-Wall`` and slang on the simulation build and on the synthesis build (ASAP7 macro stubs), every waiver with a reason in ``rtl/lint_waivers.vlt``
``make elab``           Yosys ``read_slang`` of the whole design, failing on a latch, a combinational loop, or an undriven or multiply driven net
``make test``           ``test-prims``, ``test-trace``, ``test-model``, ``test-ftq``, ``test-hist``, ``test-ras``, ``test-corr``, ``test-btb``, ``test-top`` and ``test-programs``
``make perf``           The measured targets above, ``make isolation`` included
``make isolation``      The partitioned isolation sets of ``dv/tests/isolation_tests.txt`` against the design (``isolation-model`` against the model alone)
``make synth``          Synthesis of the whole design in the OpenROAD flow on ASAP7, each unit mapped apart, with setup timing of the netlist (outside CI)
``make synth-units``    Synthesis and setup timing of every unit of ``rtl/core`` alone as its own top, three at a time (outside CI)
``make sta-top``        Setup timing of the whole design at the WC corner in OpenSTA, from the ``make synth-units`` netlists of the units linked under a synthesized netlist of the top glue (outside CI)
``make pnr``            Layout of one unit (``UNIT=chj_tage`` by default, ``UNIT=chj_bpu_top`` for the whole design) to the routed design, then its timing at both corners (outside CI)
``make pnr-report``     One table of the figures of every ``synth-units``, ``synth``, ``sta-top`` and ``pnr`` run in the build folder, failing on a missing report or section or a line it cannot read
``make gls``            Gate-level replay of one unit (``GLS_UNIT``) in Icarus against its ports recorded in a top-level test (outside CI)
``make formal``         The short proofs above: ``prims.sby``, ``hist.sby``, ``ras.sby``, the reduced-size tasks of ``smt_arb.sby``, ``ftq_ptrs.sby`` and ``ftq.sby``, and every task of ``corr.sby`` but ``bmc``
``make formal-long``    The long proofs above: the ``bmc`` tasks of ``smt_arb.sby``, ``ftq_ptrs.sby``, ``ftq.sby`` and ``corr.sby``
``make mutants``        The mutant rows of the units in ``MUTANT_UNITS``, by default every unit that has a row (the list also names ``chj_prio_enc``, which has none)
``make mutants-all``    Every row of the mutant table, whatever its unit
``make coverage``       Line, branch and toggle coverage of the RTL over the primitive, FTQ, history, return-stack, correspondence and BTB tests and the top-level and program tests, and the harness's functional bins (outside CI)
======================  ===========================================================================

CI (``.ci/run``) runs ``make lint test elab formal mutants MUTANT_FLAGS=--no-baseline`` after
``dv/scripts/setup_tools.sh`` has installed the RISC-V compiler and Spike. ``test-trace`` and
``test-programs`` need both, and they fail when either is missing.

Three runs of ``.ci/run`` are recorded, each on a clean clone with an empty HOME and the tools
already in ``$CHJ_TOOLS``, on the 8-core machine:

================================  ===========  ===============  =============  ======  ===============
Commit                            Wall time    Top-level tests  Program tests  Proofs  Mutant rows
================================  ===========  ===============  =============  ======  ===============
``e78bd6d`` (RTL of ``97955b0``)  13 min 50 s  71               42             23      30 of 30 killed
``5e445ae`` (RTL of ``b622090``)  12 min 55 s  93               42             24      30 of 30 killed
``f088ef4`` (RTL of ``5f75ff6``)  15 min 42 s  103              42             24      30 of 30 killed
================================  ===========  ===============  =============  ======  ===============

Every run passed. The run on ``e78bd6d`` had the machine to itself, and its make command took
829 s, of which ``make formal`` took 60 s and the mutant rows 312 s. On ``5e445ae`` the 24 proofs
took 59 s. On ``f088ef4`` the make command took 940 s, of which the 24 proofs took 79 s and the
mutant rows 357 s.

Synthesis and layout
--------------------

Unit synthesis
~~~~~~~~~~~~~~

The figures of release 1.0 come from one run of ``make synth-units SYNTH_UNITS_JOBS=4`` on the RTL
of commit ``97955b0``. The run was made from a checkout of commit ``34ea72e``, whose ``rtl``,
``syn`` and ``sw`` folders are the same as those of ``97955b0``. It synthesized and timed all 32
units of ``rtl/core``, four at a time, in 26 minutes 40 seconds of wall time, while proofs,
coverage builds and the performance runs shared the machine. ``python3 syn/flow_report.py BUILD``
prints these figures from the reports of the run. They are taken at the WC corner before
placement. Cells are standard cells without the macros, and area includes the macros.

===================  =======  =========  ======  =========  =============  ===============
Unit                 Cells    Flop bits  Macros  Area um2   Registered ps  Input-output ps
===================  =======  =========  ======  =========  =============  ===============
``chj_apb_regs``      23,361      2,770       0    3,085.1        1,050.6            174.8
``chj_btb``            5,445        135      16   22,608.1          764.0             none
``chj_corr``         140,955     10,305       2   16,523.5          425.3           -109.3
``chj_corr_check``     4,185        326       0      524.8          733.6             53.1
``chj_corr_pbt``      48,461      4,078       2    5,915.1          706.4           -193.1
``chj_corr_pot``     110,222      5,901       0   12,043.4          675.8           -158.2
``chj_dep_learn``     13,276        640       0    1,465.5          480.1           -358.6
``chj_dep_pred``     107,931      9,402       6   14,343.5          309.9           -220.0
``chj_dep_table``     27,370      2,015       6    4,625.8          669.4            225.1
``chj_dep_window``    81,685      6,779       0    9,661.4          413.9            -99.0
``chj_ftq``           29,245      1,934      54    7,967.7          344.2           -420.1
``chj_ftq_entries``   13,258      1,307       2    1,782.9        1,095.4            175.7
``chj_ftq_issue``      1,817        271       2      702.1          931.0             59.5
``chj_ftq_ptrs``       2,693         82       0      300.0          460.1           -431.9
``chj_ftq_retire``     5,520        156      36    3,532.9          967.4            297.8
``chj_hist``          34,569      1,530       0    3,594.2          768.5             none
``chj_iso_ctrl``       4,625        415       0      553.2          852.4             -6.6
``chj_ittage``         1,710         96       8    4,320.6          966.0             none
``chj_l0_btb``        40,763      4,752       0    5,510.2          868.5           -113.2
``chj_pce``           62,742      5,715       0    7,682.7          357.6           -534.4
``chj_pce_launch``     7,367          0       0      777.2           none           -383.3
``chj_pce_port``      13,326        342       0    1,378.4          545.6           -249.3
``chj_pce_stride``    30,204      3,585       0    3,956.8          491.5           -389.2
``chj_pred_pipe``     11,136      1,321       0    1,377.0          575.7           -189.4
``chj_ras``           49,879      6,372       0    6,308.5          291.6            280.1
``chj_smt_arb``          703         87       0       84.6          853.9             32.4
``chj_tage``          12,299        476      49   21,123.7          749.0             none
``chj_train``         59,274      6,850       0    7,380.2          319.6           -563.2
``chj_train_lane``     4,599          0       0      425.5           none           -120.4
``chj_train_queue``   43,030      5,286       0    5,498.4        1,052.7            164.1
``chj_train_write``    6,373        738       0      764.4        1,066.1             63.6
``chj_walk_step``         87         12       0       12.7        1,326.3            374.6
===================  =======  =========  ======  =========  =============  ===============

"Registered" is the worst setup slack of the paths that start or end at a register or macro, and
"Input-output" that of the combinational paths from an input to an output. The 15 units of
``CHJ_TOP_UNITS`` are the instances of ``chj_bpu_top``. Together they have 584,637 cells, 52,160
flop bits and 135 macros in 122,462.8 um2. The other 17 rows are parts of those units, synthesized
alone as well. Their inputs come from registers or logic of the parent unit, so their input-output
rows overstate what the parent sees. ``chj_pce_launch`` and ``chj_train_lane`` hold no flop.

Every registered path of every unit keeps at least 250 ps. The tightest are ``i_train_rec`` into
``pred_r`` of ``chj_ras`` (291.6 ps), ``u_table.p2_set_r`` to ``o_events`` of ``chj_dep_pred``
(309.9 ps), ``i_rec`` into ``u_queue.queue_r`` of ``chj_train`` (319.6 ps), ``i_ex_redirect`` to
a checkpoint macro read address of ``chj_ftq`` (344.2 ps) and ``i_redirect_ex`` into ``chain_r``
of ``chj_pce`` (357.6 ps). All 5,779 setup endpoints below 250 ps lie on input-output paths. These
are the worst input-output paths of the units of ``CHJ_TOP_UNITS`` that have one below 0 ps:

=================  ================================================  ========  =========
Unit               Path                                              Slack ps  Endpoints
=================  ================================================  ========  =========
``chj_train``      ``i_rec`` to ``o_events``                           -563.2         64
``chj_pce``        ``i_redirect_ex`` to ``o_events``                   -534.4         10
``chj_ftq``        ``i_ex_redirect`` to ``o_snoop_chk``                -420.1          2
``chj_dep_pred``   ``i_walk_hold`` to ``o_events``                     -220.0          8
``chj_pred_pipe``  ``i_pce_s2_resp`` to ``o_l0_wr``                    -189.4         19
``chj_l0_btb``     ``i_lookup_ctx`` to ``o_resp``                      -113.2         82
``chj_corr``       ``i_tail_fsn`` to ``o_s2_resp``                     -109.3         50
``chj_iso_ctrl``   ``i_ex_redirect`` to ``o_ex_ctx_change``              -6.6          1
=================  ================================================  ========  =========

A unit timed alone carries 40% of the 2.5 ns cycle as the budget of each port, which leaves a
path from an input to an output 500 ps (constraints below). Each of these paths is a part of a
longer path between units, which ``make sta-top`` times whole. The FTQ also has ``i_mode`` to
``o_fetch_req`` at -418.3 ps (106 endpoints), and the dependence predictor has the P1 redirect
drop, ``i_redirect_pd`` to ``o_launch``, at -180.6 ps. At the BC corner only ``chj_train`` has
negative setup slack before placement (-16.6 ps, total -33.2 ps). The timing script reports no BC
path, so those endpoints are not named.

After the isolation fixes, ``make synth-units SYNTH_UNITS_JOBS=4`` on the RTL of commit
``b622090`` took 10 minutes 59 seconds on the 8-core machine while ``make perf`` shared it. Four
units changed, and every other unit gave the figures of the table above again:

===================  =======  =========  ======  =========  =============  ===============
Unit                 Cells    Flop bits  Macros  Area um2   Registered ps  Input-output ps
===================  =======  =========  ======  =========  =============  ===============
``chj_ftq``           29,613      2,000      54    8,022.2          339.6           -524.4
``chj_ftq_entries``   13,668      1,371       2    1,835.8        1,082.3            174.1
``chj_hist``          35,674      1,530       0    3,712.6          737.9             none
``chj_iso_ctrl``       4,789        417       0      559.7          835.3            -66.5
===================  =======  =========  ======  =========  =============  ===============

The 15 units of ``CHJ_TOP_UNITS`` then have 586,274 cells, 52,228 flop bits and 135 macros in
122,642.2 um2. The FTQ's 66 new flop bits are the clear marks of its entries and the clear of each
thread's repair. Its worst input-output path runs from ``i_ex_redirect`` to ``o_snoop_chk``, and
that of ``chj_iso_ctrl`` from ``i_ex_redirect`` to ``o_ex_ctx_change``, which now also says whether
the ASID missed the map. Every registered path of every unit still keeps at least 250 ps.

The FTQ now reads the clear mark of a mispredicted block at the registered entry of its held
truncation and takes the start and context-change clears from the repair registers (commit
``5f75ff6``). ``make synth-units SYNTH_UNITS_JOBS=5`` on commit ``d8f4118``, whose RTL is that of
``5f75ff6``, took 16 minutes 35 seconds on the 8-core machine while tests and proofs shared it.
Two units changed, and every other unit gave the figures of the tables above again:

===================  =======  =========  ======  =========  =============  ===============
Unit                 Cells    Flop bits  Macros  Area um2   Registered ps  Input-output ps
===================  =======  =========  ======  =========  =============  ===============
``chj_ftq``           29,253      2,000      54    7,980.7          408.2           -449.7
``chj_ftq_entries``   13,666      1,371       2    1,841.3        1,087.9            168.8
===================  =======  =========  ======  =========  =============  ===============

The 15 units of ``CHJ_TOP_UNITS`` have 585,914 cells, 52,228 flop bits and 135 macros in
122,600.7 um2. The FTQ's worst input-output path is again ``i_mode`` to ``o_fetch_req`` (106
endpoints), and ``i_ex_redirect`` to ``o_snoop_chk`` keeps -375.6 ps. The unit's ports from
``i_mode``, ``i_ex_redirect``, ``i_pd_redirect`` and ``i_retire`` to ``o_redirect_ex`` keep
-151.8 ps, -164.1 ps, -150.9 ps and -170.8 ps alone (-226.9 ps to -252.0 ps on ``b622090``,
-129.8 ps to -151.8 ps on the release), read with ``report_checks`` between the ports of the unit
netlist outside the make targets.

Top-level timing
~~~~~~~~~~~~~~~~

A flat synthesis of the whole design takes too long, so ``make sta-top`` times the block from the
unit netlists instead. It synthesizes the glue of ``chj_bpu_top`` (the event and error ORs, the
idle AND and the reset gate of the load port) in the same flow settings, with the units of
``CHJ_TOP_UNITS`` in ``syn/config.mk`` as black boxes. OpenSTA then links the glue with the
netlists that ``make synth-units`` left in the build folder and times it with
``syn/constraint.sdc`` and the WC Liberty files of the cells and macros. The reset is left out, as
in the unit runs. A path between units is timed on its real drivers and loads rather than on the
40% budget at each unit port, but the wires carry no parasitics before placement. Run the units
first, all from the same RTL:

.. code-block:: sh

   make synth-units UNITS="chj_iso_ctrl chj_smt_arb ..." SYNTH_UNITS_JOBS=2
   make sta-top

The target fails when a unit netlist is missing or older than an RTL file, when a unit is not linked
as a module or a cell has no Liberty view, and when a report section is missing or holds no path.
The age check compares file times, so run both targets in the same checkout. A fresh checkout makes
every netlist look older than the RTL, even when the RTL is the same. ``make pnr-report`` prints the
same sections. Each section gives the worst setup path of one group at the WC corner with the units
it passes through. The redirect and snoop sections start at every start point outside the units in
the fan-in of the FTQ's redirect or snoop inputs, which are the port registers of the glue.

=====================  ==================  =========================================  ===================
Section                From                Through                                    To
=====================  ==================  =========================================  ===================
``redirect:u_ftq``     Redirect inputs                                                FTQ registers and macros
``redirect:<unit>``    Redirect inputs     The unit's redirect inputs                 The unit's registers
``repair:<unit>``      Any start point     The repair inputs of the unit              The unit's registers
``snoop:u_dep_pred``   Snoop inputs        ``o_snoop_chk`` of the FTQ                 Dependence predictor registers
``through``            Any start point     One input and one output of a unit         Any endpoint
``s1:<unit>``          The unit's macros   The unit's response outputs                Any endpoint
``worst``                                                                             The 20 worst endpoints
``tight``                                                                             Every endpoint below 250 ps
=====================  ==================  =========================================  ===================

The ``through`` section has one row for each pin group through which a path passes a unit from an
input to an output without a register. A pin group is one input port and one output port of the
unit, each bus counted once. The groups are found in the unit's own netlist, which is linked alone
for this, and every input port among the start points of an output port's fan-in forms a group
with that output. The reset is left out, as in the timing. Each group is then timed in the linked
block through the unit's pins of its two ports, so its row gives the worst path that passes the
unit there, wherever that path starts and ends. A group with no constrained path at the top is
listed as untimed and fails ``make pnr-report``, and a group that no path passes at all is listed as
unconnected. Three rows are added by name:

==============  ==========================================================  ==================================
Row             Through                                                     To
==============  ==========================================================  ==================================
``repair``      ``i_repair`` of the histories                               The registers behind ``o_hist``
``redirect``    ``i_ex_redirect`` or ``i_pd_redirect`` of the FTQ, then     Any endpoint
                ``o_redirect_ex`` or ``o_redirect_pd``
``snoop``       ``i_snoop`` and ``o_snoop_chk`` of the FTQ, then            Dependence predictor registers
                ``i_snoop_chk`` of the dependence predictor
==============  ==========================================================  ==================================

The histories take a repair checkpoint into the registers behind ``o_hist`` in the cycle in which
it arrives, so the ``repair`` row ends at those registers and not at the unit output. The target
also fails when a unit has no count of its pin groups, when a unit's rows do not match its count,
and when a named row has no timed path.

The pin groups make ``make sta-top`` much longer. On commit ``657d008`` it took 20 minutes 43
seconds on a machine at a load of 15 to 18, and about 16 and a half minutes of that went to the 228
groups, each a search of the whole block.

Release figures
^^^^^^^^^^^^^^^

``make synth-units SYNTH_UNITS_JOBS=4`` and then ``make sta-top``, both with one build folder in a
checkout of the release commit ``97955b0``, took 20 minutes 7 seconds and 7 minutes 45 seconds on
a machine that also ran gate-level replays and a proof. That unit run gave the same table as the
unit run above, figure for figure. The first ``make sta-top`` on the release, in the build folder
of the unit run above, stopped at its netlist date check, because that run was made in the
checkout of ``34ea72e``. ``make sta-top`` linked 586,264 cells. No endpoint and no pin group lies
below 250 ps at the WC corner before placement. The worst path of the block has 309.4 ps and runs
from the walk register of ``chj_iso_ctrl`` through the training unit's write request, the
arbiter's grant and the isolation unit's walk output into the correspondence s2 register. Register
and pin names are shortened by the suffixes that synthesis adds and by the RAM wrapper's bank and
slice levels. "Units passed" names the units in the order that the path enters them, from the
start point.

========================  ========  ================================================================  ===========================
Section                   Slack ps  End                                                               Units passed
========================  ========  ================================================================  ===========================
``redirect:u_ftq``        679.5     ``u_ftq/u_retire.g_meta[0].u_meta_ram.fakeregfile_32x46/wen_in``  top > ftq > pred_pipe > ftq
``redirect:u_iso_ctrl``   1239.8    ``u_iso_ctrl/o_flop_clear[1]/D``                                  top > ftq > iso_ctrl
``redirect:u_pred_pipe``  1147.2    ``u_pred_pipe/o_l0_lookup_pc[54]/D``                              top > ftq > pred_pipe
``redirect:u_train``      1591.2    ``u_train/start_clear_r[1]/D``                                    top > ftq > train
``redirect:u_dep_pred``   1063.2    ``u_dep_pred/u_window.window_now[5511]/D``                        top > ftq > dep_pred
``redirect:u_pce``        809.7     ``u_pce/chain_r[834]/D``                                          top > ftq > pce
``redirect:u_corr``       625.4     ``u_corr/u_pot.pot_ptr_r[35]/D``                                  top > ftq > corr
``repair:u_hist``         1481.7    ``u_hist/o_hist[407]/D``                                          ftq > hist
``repair:u_ras``          1173.6    ``u_ras/pred_r[46]/D``                                            ftq > ras
``snoop:u_dep_pred``      1499.8    ``u_dep_pred/u_window.o_p1_valid[1]/D``                           top > ftq > dep_pred
``s1:u_btb``              742.0     ``u_corr/u_check.s2_res_r[24]/D``                                 btb > pred_pipe > corr
``s1:u_tage``             1666.9    ``u_pred_pipe/s2_tage_r[152]/D``                                  tage > pred_pipe
``s1:u_ittage``           1894.1    ``u_pred_pipe/s2_ittage_r[78]/D``                                 ittage > pred_pipe
========================  ========  ================================================================  ===========================

Eleven units have 224 input-output pin groups between them. ``chj_btb``, ``chj_hist``,
``chj_tage`` and ``chj_ittage`` have none. 222 groups are timed at the top, none is untimed, and
two are unconnected: ``i_pce_s2_resp`` to ``o_ras_pred`` and ``i_ras_pred`` to ``o_ras_pred`` of
the pipeline reach only bits of ``o_ras_pred`` that ``chj_ras`` does not read. No group lies below 250 ps. The named rows and
every group below 400 ps:

==============  ====================================================  ========  ====================================================
Row             Pin group                                             Slack ps  Units passed
==============  ====================================================  ========  ====================================================
``repair``      ``chj_hist`` ``i_repair`` to ``o_hist``               1481.7    ftq > hist
``redirect``    ``chj_ftq`` ``i_ex_redirect`` or ``i_pd_redirect``    325.4     top > ftq > pce > corr
                to ``o_redirect_ex`` or ``o_redirect_pd``
``snoop``       ``chj_ftq`` ``i_snoop`` to ``o_snoop_chk``            1499.8    top > ftq > dep_pred
\               ``chj_iso_ctrl`` ``i_grant`` to ``o_walk``            309.4     iso_ctrl > train > smt_arb > iso_ctrl > corr
\               ``chj_smt_arb`` ``i_write_request`` to ``o_grant``    309.4     the same
\               ``chj_train`` ``i_walk`` to ``o_write_request``       309.4     the same
\               ``chj_ftq`` ``i_mode`` to ``o_redirect_pd``           314.5     iso_ctrl > ftq > pce > corr
\               ``chj_pce`` ``i_redirect_pd`` to ``o_complete``       314.5     iso_ctrl > ftq > pce > corr
\               ``chj_ftq`` ``i_ex_redirect`` to ``o_redirect_pd``    325.4     top > ftq > pce > corr
\               ``chj_ftq`` ``i_pd_redirect`` to ``o_redirect_pd``    337.1     top > ftq > pce > corr
\               ``chj_ftq`` ``i_retire`` to ``o_redirect_pd``         338.1     top > ftq > pce > corr
\               ``chj_ftq`` ``i_mode`` to ``o_redirect_ex``           339.4     iso_ctrl > ftq > pce > corr
\               ``chj_pce`` ``i_redirect_ex`` to ``o_complete``       339.4     iso_ctrl > ftq > pce > corr
\               ``chj_smt_arb`` ``i_ras_live`` to ``o_grant``         357.8     ras > smt_arb > iso_ctrl > corr
\               ``chj_pred_pipe`` ``i_pce_s2_resp`` to                372.7     corr > pred_pipe > hist
                ``o_hist_override_valid``
\               ``chj_pred_pipe`` ``i_pce_s2_resp`` to ``o_l0_wr``    373.2     corr > pred_pipe > l0_btb
\               ``chj_ftq`` ``i_pd_redirect`` to ``o_redirect_ex``    388.1     top > ftq > pce > corr
\               ``chj_ftq`` ``i_retire`` to ``o_redirect_ex``         388.5     top > ftq > pce > corr
\               ``chj_ftq`` ``i_ex_redirect`` to ``o_redirect_ex``    389.0     top > ftq > pce > corr
==============  ====================================================  ========  ====================================================

The other 206 timed groups keep at least 421.5 ps (``chj_ftq`` ``i_mode`` to ``o_fetch_req``,
from the mode register to the fetch port), and ``make pnr-report`` lists them all. The groups of
the table end in the correspondence s2 registers, either through the engine, whose completion
output a redirect squashes in the cycle in which it arrives, or through the arbiter's grant and
the isolation unit, and the override path ends in the history and L0 registers. The input-output
paths that the units show alone keep more at the top: ``chj_train``'s ``i_rec`` to ``o_events``
925.4 ps, ``chj_pce``'s ``i_redirect_ex`` to ``o_events`` 813.5 ps, ``chj_dep_pred``'s
``i_walk_hold`` to ``o_events`` 1452.0 ps and ``i_redirect_pd`` to ``o_launch`` 1406.5 ps. The
repair into the histories keeps 1481.7 ps at the top before placement, because the checkpoint
leaves FTQ registers, whereas the routed ``chj_hist`` alone (RTL of ``c9f75b2``) missed by 41.0 ps
under the 1,000 ps budget of its input. Its fourth layout meets that budget.

Figures after the isolation fixes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make sta-top`` on the unit run of commit ``d8f4118`` above, in the same checkout, took 12
minutes 8 seconds and linked 587,541 cells. No endpoint and no pin group lies below 250 ps at the
WC corner before placement. The worst path of the block has 310.0 ps and runs from the mode
register of ``chj_iso_ctrl`` through the FTQ's ``i_mode`` to ``o_redirect_pd`` group and the
engine's ``i_redirect_pd`` to ``o_complete`` group into the correspondence s2 register. The named
rows are ``repair`` 1509.7 ps, ``redirect`` 343.9 ps and ``snoop`` 1446.4 ps. The sections that
changed from the release are ``redirect:u_ftq`` 708.0 ps, ``redirect:u_iso_ctrl`` 1260.3 ps,
``redirect:u_pred_pipe`` 1166.3 ps, ``redirect:u_train`` 1570.4 ps, ``redirect:u_dep_pred``
1064.9 ps, ``redirect:u_pce`` 828.2 ps, ``redirect:u_corr`` 615.9 ps, ``repair:u_hist`` 1509.7 ps
and ``snoop:u_dep_pred`` 1446.4 ps, and the others keep their release figures. The pin groups
below 400 ps:

==================================================================  ========  ====================================================
Pin group                                                           Slack ps  Units passed
==================================================================  ========  ====================================================
``chj_ftq`` ``i_mode`` to ``o_redirect_pd``                            310.0  iso_ctrl > ftq > pce > corr
``chj_pce`` ``i_redirect_pd`` to ``o_complete``                        310.0  iso_ctrl > ftq > pce > corr
``chj_ftq`` ``i_mode`` to ``o_redirect_ex``                            319.6  iso_ctrl > ftq > pce > corr
``chj_pce`` ``i_redirect_ex`` to ``o_complete``                        319.6  iso_ctrl > ftq > pce > corr
``chj_iso_ctrl`` ``i_grant`` to ``o_walk``                             338.6  iso_ctrl > train > smt_arb > iso_ctrl > corr
``chj_smt_arb`` ``i_write_request`` to ``o_grant``                     338.6  the same
``chj_train`` ``i_walk`` to ``o_write_request``                        338.6  the same
``chj_ftq`` ``i_ex_redirect`` to ``o_redirect_pd``                     343.9  top > ftq > pce > corr
``chj_smt_arb`` ``i_ras_live`` to ``o_grant``                          344.0  ras > smt_arb > iso_ctrl > corr
``chj_ftq`` ``i_retire`` to ``o_redirect_ex``                          348.9  top > ftq > pce > corr
``chj_ftq`` ``i_retire`` to ``o_redirect_pd``                          350.7  top > ftq > pce > corr
``chj_ftq`` ``i_pd_redirect`` to ``o_redirect_pd``                     362.1  top > ftq > pce > corr
``chj_ftq`` ``i_pd_redirect`` to ``o_redirect_ex``                     367.2  top > ftq > pce > corr
``chj_ftq`` ``i_ex_redirect`` to ``o_redirect_ex``                     370.5  top > ftq > pce > corr
``chj_pred_pipe`` ``i_pce_s2_resp`` to ``o_l0_wr``                     373.2  corr > pred_pipe > l0_btb
``chj_ftq`` ``i_mode`` to ``o_fetch_req``                              381.6  iso_ctrl > ftq > top
``chj_pred_pipe`` ``i_pce_s2_resp`` to ``o_hist_override_valid``       383.3  corr > pred_pipe > hist
==================================================================  ========  ====================================================

Two earlier runs on the isolation fixes missed the margin. On the units of commit ``27af0ac``,
which read the clear mark of a redirected block beside the range checks from the redirect's entry
decode, the block kept 225.4 ps on 52 endpoints through the FTQ's ``i_mode`` to ``o_redirect_pd``
group. On commit ``b622090``, which read the mark in the repair cycle from a register loaded from
the winner-selected entry and formed the context-change clear from the accept and winner nets, it
kept 246.5 ps on 30 endpoints through the ``i_mode`` to ``o_redirect_ex`` group (linked 587,901
cells, 17 minutes 8 seconds with its unit run), and the FTQ alone had -524.4 ps from
``i_ex_redirect`` to ``o_snoop_chk``. The clear flops loaded the winner and accept nets, which also
form ``o_redirect_ex``, ``o_redirect_pd`` and the snoop drop, and synthesis then buffered those
nets and the redirect inputs in longer chains. Commit ``5f75ff6`` removes those loads but one,
the registered context-change bit on each thread's winner select.

Changes to top-level paths
^^^^^^^^^^^^^^^^^^^^^^^^^^

The block reached these figures through the changes below. Each row gives ``make sta-top`` on its
commit at the WC corner before placement, so its figures are of that commit. The architecture
guide describes the structures under slot arbitration, the L0 BTB, the main BTB and histories and
repair.

.. list-table:: Top-level path changes
   :header-rows: 1
   :widths: 12 48 28 12

   * - Commit
     - Change
     - Worst path
     - Endpoints below 250 ps
   * - ``a241631``
     - Before the changes. The redirect, retire and snoop ports fed the FTQ's range check and
       redirect broadcast directly
     - -1,308.6 ps from ``i_ex_redirect_fsn`` through the FTQ, the pipeline, the correspondence
       unit and the engine back into the correspondence unit
     - 32,834 (19,735 below 0 ps)
   * - ``36dc9dc``
     - Design review row 33 registered the redirect, retire and snoop ports and took the
       wraparound scrub from the tail registers, and the prediction slot path from the FTQ
       pointers through the arbiter, s0 and the L0 lookup was shortened inside the units
     - 163.1 ps from ``walk_active_r`` of ``chj_iso_ctrl`` through the training unit, the
       arbiter, s0 and the L0 lookup into the histories
     - 1,095
   * - ``5a0fe46``
     - The L0 compares the PCs of both threads in every cycle, so ``pred_tid`` only selects a
       finished s0 prediction, and the BTB finds the jalr candidate from the pairwise slot
       compares of its sort
     - 203.2 ps from the correspondence s2 check through the pipeline into the histories
     - 576
   * - ``95c4ecf``
     - Only a redirect gates ``o_hist_s0_valid``, and the histories drop the s0 update beside an
       override or a wait of the same thread
     - 215.7 ps on the same path, now through ``o_hist_override_valid``
     - 302
   * - ``9fe554d``
     - The histories form both next states of each thread before the override valid arrives,
       which then drives only a 2:1 select in front of each history register (``baeeb1a``)
     - 312.6 ps from the mode register of ``chj_iso_ctrl`` into the correspondence s2 register
     - 0
   * - ``44cacfe``
     - Every BTB bank finds and orders its own hits against its own copy of the lookup key
       (``ab67e11``), and the dependence table clears the confidence of invalid ways before the
       learning update
     - 315.0 ps on the same path
     - 0
   * - ``27af0ac``
     - The isolation fixes: history clears, clear marks read beside the FTQ's range checks, and
       the map-miss context change
     - 225.4 ps, mode register through the FTQ's predecode output, the engine and the
       correspondence check
     - 52
   * - ``b622090``
     - The clear mark read in the repair cycle from the registered entry
     - 246.5 ps, the same path through the FTQ's execute output
     - 30
   * - ``5f75ff6``
     - The clear mark read at the held truncation's registered entry, and the start and
       context-change clears taken from the repair registers, so no clear flop loads the FTQ's
       winner and accept nets
     - 310.0 ps, mode register through the FTQ's predecode output, the engine and the
       correspondence check
     - 0

On ``a241631`` a second chain ran from the FTQ tail pointers through the arbiter, s0 and the L0
lookup into the s1 registers of the pipeline and the histories (-224.6 ps). After ``5a0fe46`` the
remaining path formed the used and wait flags of the s2 check, which leave the correspondence unit
1,051 ps after the clock edge, and passed the pipeline's target choice, override and wait into
the squash that gated ``o_hist_s0_valid``. Up to the run of ``657d008`` with the scripts of
``92029bb``, the redirect and snoop sections started only at the valid registers of the ports,
which a name pattern picked, so those sections read too high. The ``worst`` and ``tight`` lists
covered every path and were not affected.

A Yosys equivalence check of ``chj_hist`` on commits ``657d008`` and ``baeeb1a`` (``equiv_make``,
``equiv_simple`` and ``equiv_induct`` with the registers matched by name, run outside the
make targets) proved all 6,790 equivalence points of the late override select, and the assertions
``a_override_update`` (in every cycle with an override) and ``a_own_update`` (in every cycle)
check both prepared updates against the shadow model.

Constraints and port clocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every flow run uses one configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). You select the design with ``UNIT`` for ``make pnr`` and the flow variable
``CHJ_UNIT`` underneath. The clock is 2.5 ns. Every data port carries the boundary budget of 40% of
the cycle as its maximum delay, an input minimum delay of 100 ps and an output minimum delay of
-50 ps. The port delays are taken from a virtual clock. A far-side register sits behind the
top-level tree, so a port path is timed against a clock of about the depth of the unit's own tree
rather than the ideal clock at the port. Until the tree is built, the virtual clock and the core
clock carry the same ideal latency of 650 ps (``CHJ_CLOCK_LATENCY`` in ``syn/config.mk``), so the
synthesis and placement figures do not depend on it. Once the tree is built,
``syn/cts_hook.tcl`` (the flow's ``PRE_CTS_TCL`` hook) moves every port delay of the constraint
file, with its figures unchanged, from the virtual clock to the core clock at a reference pin. For
the outputs this is the clock pin of the unit's register or macro that the tree reaches first (the
earliest arrival over both corners, which is at BC), and for the inputs the one that it reaches
last (the latest arrival, at WC). The pins are picked once, after clock-tree synthesis, and the
later stages keep them. The timer propagates the tree to each pin at each corner, so the WC checks
take the far-side register at its WC arrival and the BC checks at its BC arrival. The third
layout of ``chj_hist`` and the first of ``chj_btb`` gave the virtual clock the earliest and latest arrival
measured on the tree as its minimum and maximum latency instead, one figure for both corners, so
their BC hold checks at the outputs took the capturing register at its WC arrival.

OpenSTA keeps one reference pin for each port and clock, so the hold checks that the flow repairs
take the same far-side register as setup. A capturing register at the late end of the tree, or a
launching register at the early end, leaves up to the unit's own clock skew less hold slack. The
final timing of ``make pnr`` therefore checks hold once more with only the minimum port delays,
referenced the other way round (``chj_port_clock::opposite_hold`` in ``syn/port_clock.tcl``), and
``make pnr-report`` gives its worst slack at each corner as the far-end hold column. That figure
is the worst hold slack of the whole design under those delays, register-to-register paths
included. Each pin is picked once for both corners (by its BC arrival for the outputs and its WC
arrival for the inputs), so at the other corner it need not be the extreme one, and the far-end
figure can be optimistic by the difference.

Before placement the reset input is reported apart and left out of the other paths,
because its net is buffered only at placement. A unit synthesized alone has this budget on both
sides of a combinational path from an input to an output, which leaves that path 500 ps. Such a
path is a part of a longer path between two units at the top, so its slack at unit level shows
where the top-level path spends its time rather than a failure of its own.

Changes to unit paths
~~~~~~~~~~~~~~~~~~~~~

The structures below were changed to clear unit paths below 250 ps. Each change was measured with
``make synth-units`` (WC, before placement) on the commits named, and the figures are of those
commits, not of the release.

.. list-table:: Unit path changes
   :header-rows: 1
   :widths: 16 48 36

   * - Unit
     - Change
     - Worst path before and after
   * - ``chj_pce_port``
     - The generator grant no longer ripples through the nine candidates, and the port presents its
       queue head behind a registered thread. The grant was later formed once, on the candidates
       that remain after the mode has removed the other thread's
     - ``i_chain`` through the grant into the presented request, -85.6 ps on ``ae7cfe0``, and
       583.8 ps registered on ``31d5d72``. The single grant gave 536.2 ps on ``3522639`` and
       525.5 ps on ``845ed23``
   * - ``chj_pce``
     - The engine takes the mode from its own copy and checks the target of every chain that can
       complete before the completion is chosen
     - Ten groups below 250 ps before, the worst 49.5 ps from the chain table to the
       ``chain_completed`` event, and 356.0 ps on ``31d5d72``
   * - ``chj_ftq``
     - Each checkpoint and metadata RAM takes its write row from its own copy of the tail rows,
       kept apart by a ``keep`` attribute, so that no write-address net reaches more than 9 macro
       pins
     - The macro write-address pins at -276.2 ps on ``a241631`` (one AO21 on 52 macro pins), and
       307.0 ps registered on ``a69ba64``
   * - ``chj_ftq``
     - The truncated ends of the blocks moved from flops into two ``fakeregfile_32x46`` arrays
     - 4,627 to 1,920 flop bits and 47,436 to 28,715 cells, with 289.6 ps and 259.5 ps
       registered, on ``3522639`` and ``8492657``
   * - ``chj_train``
     - The queue writes each block-end update into the free slots where its push can land, the
       pointer sums come from registers, and lane 1's allocation filter check is made beside
       lane 0
     - ``i_rec`` through both lanes into ``u_queue.queue_r``, 102.8 ps at 5,260 endpoints before,
       and 463.4 ps on ``a241631``
   * - ``chj_tage``
     - Each use-alternate counter forms its results of one and two steps from its own register,
       and the lane contexts only select one
     - ``i_use_alt_upd`` to ``use_alt_r``, 356.9 ps on ``a241631``, and 611.3 ps registered on
       ``8ba9a89``
   * - ``chj_dep_pred``
     - The window registers every learning request after its lookup, and the learning unit filters
       and pushes it in the next cycle (design review row 32)
     - ``i_l2j_rec`` through the jump lookup, the filter and the push into the queues, -205.1 ps
       input to register on ``3522639``, and 265.1 ps on ``a9e6c6c``
   * - ``chj_btb``
     - Every bank compares its own read data against its own copy of the lookup key, and only the
       payload passes a bank multiplexer
     - 656.3 ps registered on ``5a0fe46``, and 756.6 ps on ``ab67e11``
   * - ``chj_ftq_ptrs``, ``chj_smt_arb``, ``chj_pred_pipe``, ``chj_l0_btb``
     - The prediction slot path from the FTQ pointers through the arbiter, s0 and the L0 lookup was
       shortened, as the architecture guide describes under slot arbitration and the L0 BTB
     - Timed whole by ``make sta-top`` from commit ``36dc9dc`` on (top-level timing above)

Layout of single units
~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` was not run on the release RTL, because one layout runs at a time here and takes
20 minutes to four hours. After the release it was run once, for the history clear of
``chj_hist``. Each layout below names the commit of its RTL.

``make pnr`` has placed ``chj_tage`` with its 49 macros on a 232.9 um square die at 40% utilization.
The macro placer leaves 4 um between neighbouring macros, which is two halos and holds no placement
row. The first run stopped in detailed placement because 54 repair buffers sat in those gaps out
of reach of the default displacement, so detailed placement may now move a cell up to 3,000 um.
The rerun passed placement and clock-tree building, but the repair after clock-tree synthesis
stopped at the maximum buffer count (RSZ-0060): the port delays were still taken from the ideal
clock, so the macro-to-output paths failed by about 519 ps and the inputs into the macros broke
hold by up to 567 ps once the tree delayed the macros.

The second attempt took the port delays from the virtual clock described above. The flow's
clock-tree step marks every clock propagated, the virtual one too, which dropped its latency from
the SDC that the later stages read, so the flow's ``PRE_CTS_TCL`` hook of that time
marked it ideal again after the tree was built. After placement the worst setup slack at the WC
corner was -163.2 ps, from ``i_use_alt_upd`` through about 1.5 ns of logic to ``use_alt_r``. The
tree reaches the macros between 236 ps and 664 ps after the clock port, a skew of 428 ps. After
the repair that follows clock-tree synthesis, the worst setup slack was -1.6 ps, and hold on the
TAGE response outputs stayed at -268.2 ps, because the macros on the short branches of the tree
launch them early. Global routing finished with no overflow (457,420 um of wire), and the repair
after it left a worst setup slack of about -95 ps on ``use_alt_r``. The result of detailed routing
is not recorded here. This layout was made before the use-alternate change above. The third
layout, below, is on the RTL with the change.

The first layout of ``chj_hist`` (``make pnr UNIT=chj_hist``, on commit a241631) still took the
port clock at a fixed 650 ps after the tree was built. The unit's own tree has four buffer levels
and reaches its registers between 196 ps and 245 ps after the clock port, so every history output
started about 450 ps before the virtual clock's edge and broke hold by up to 505.7 ps at 506
endpoints. The setup repair after clock-tree synthesis closed setup (worst slack +0.4 ps at the
output registers), and the hold repair then added buffers until it gave up at -330.6 ps with 36%
more area, and detailed placement failed on 44 of those buffers (DPL-0036). The run stopped there,
so the unit has no routed figures. A port latency measured on the built tree replaced the
fixed figure after this run. On the same placed design it gives the outputs 196 ps to 245 ps.

The third layout of ``chj_hist`` (``make pnr UNIT=chj_hist`` on the RTL of commit ``c9f75b2``, whose
history logic comes before the s0 history gate of ``95c4ecf`` and the late override select of
``baeeb1a``) took the port clock from the built tree and routed to the end in 3 h 32 min on the
shared machine, 2 h 36 min of it in detailed routing (8.6 GB at its peak, 8,280 routing violations
after the first pass and none after the last). A second layout of the unit, with the same settings,
reached detailed routing but did not finish before its release. ``make pnr-report`` gives these
figures of the routed design:

=========================  ===========================================================
Figure                     ``chj_hist``
=========================  ===========================================================
Standard cells             31,228 (1,530 flop bits, no macro)
Area, utilization          3,334.8 um2, 46.9%
WC setup, worst and total  -41.0 ps, -115.2 ps
WC hold, worst and total   +79.5 ps, 0 ps
BC setup, worst and total  +660.4 ps, 0 ps
BC hold, worst and total   -25.4 ps, -6,017.1 ps
DRC and antenna            0 and 0
Wire length                186,002 um
=========================  ===========================================================

The setup misses lie on 72 endpoints from ``i_repair`` through the repair select into the
``o_hist`` registers, with the input delay of 1,000 ps taken after the port clock's tree latency
of 257.8 ps. The register-to-register paths keep 1,095.5 ps and the outputs 926.5 ps. The hold
repair of that run read only the WC corner, so hold at the BC corner is left negative on the paths that the
repair did not buffer. The unit misses the target of no negative slack at either corner by these
figures, after two layouts that reached routing.

The fourth layout of ``chj_hist`` (``make pnr UNIT=chj_hist`` on commit ``c5038d2``, whose
``chj_hist.sv`` and package are those of the current RTL) adds the history clear to the unit. It
ran with the port clock taken from the built tree, the hold margin of ``syn/config.mk`` and three
flow cores on the otherwise lightly loaded 8-core machine, and routed to the end in 56 min, 41 min
of it in detailed routing (10.4 GB at its peak, 8,422 routing violations after the first pass and
none after the last). ``make pnr-report`` gives these figures of the routed design:

=========================  ===========================================================
Figure                     ``chj_hist``, fourth layout
=========================  ===========================================================
Standard cells             37,317 (1,530 flop bits, no macro)
Area, utilization          3,859.5 um2, 41.7%
WC setup, worst and total  +42.4 ps, 0 ps
WC hold, worst and total   +98.4 ps, 0 ps
BC setup, worst and total  +801.5 ps, 0 ps
BC hold, worst and total   +25.0 ps, 0 ps
Far-end hold, WC and BC    +86.4 ps and +15.0 ps
DRC and antenna            0 and 0
Wire length                216,692 um
=========================  ===========================================================

The unit meets the layout target at both corners, also in the far-end hold check that the repairs
do not see. The least setup slack lies on 70 endpoints from ``i_repair`` into the ``o_hist``
registers, and the paths from ``i_repair`` into the buffer registers keep 119.3 ps. The
register-to-register paths keep 1,178.0 ps and the outputs 1,290.5 ps. The routed netlist of this
layout was not replayed (``make gls``).

The first layout of ``chj_btb`` (``make pnr UNIT=chj_btb`` on the RTL of commit ``657d008``) ran
with a hold margin of 30 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), so that the hold repairs
after clock-tree synthesis and after global routing overfix by that much. Detailed routing was
killed once by the kernel's out-of-memory handler while other builds shared the machine, and was
run again from the global route. It took 55 minutes 44 seconds and 15.0 GB at its peak, about
twice the memory of ``chj_hist`` for less than half its cells, because the 16 macros make the die
large. ``make pnr-report`` gives these figures of the routed design:

=========================  ===========================================================
Figure                     ``chj_btb``
=========================  ===========================================================
Standard cells             13,352 (54 flop bits, 16 macros)
Area, utilization          23,516.8 um2, 40.9%
WC setup, worst and total  -24.6 ps, -165.7 ps
WC hold, worst and total   +106.9 ps, 0 ps
BC setup, worst and total  +612.6 ps, 0 ps
BC hold, worst and total   -71.7 ps, -4,248.3 ps
DRC and antenna            0 and 0
Wire length                284,322 um
=========================  ===========================================================

Both misses lie on ``o_resp``. The setup paths start at the bank select registers of the RAM
wrappers (``bank_r``) and pass the read-data select, the tag compares and the hit and slot sort.
After clock-tree synthesis the worst of them had -95.8 ps: the tree reaches the registers at about
404 ps and the macros at about 488 ps, while the port clock is taken at the tree's earliest arrival
(228 ps) for capture, and the path kept 656.3 ps before placement. Every one of the 214 hold
endpoints below 0 ps at BC is an ``o_resp`` bit, from ``bank_r``, ``s1_tag_r``, ``s1_ctx_r`` or
``s1_start_slot_r``, captured by the port clock at the tree's latest arrival of the WC corner
(432.7 ps) plus the 50 ps hold of the receiver. The hold repair after clock-tree synthesis read
both corners and closed every endpoint to its margin (650 endpoints, 14 buffers), and the repair
after global routing found 226 endpoints again and added 7 buffers. The hold and the setup window
of these outputs overlap once the BC arrival is held back to the WC latency of the port clock, so
a hold buffer on them costs WC setup that they do not have. The port clock of the BC corner takes
the latency measured on the WC tree, because OpenSTA gives a clock one latency for all corners.
This was the first of two layouts of the unit.

The layout of ``chj_ittage`` (``make pnr UNIT=chj_ittage`` at commit ``ecdd5cc``, whose RTL is
that of ``5ddf3bc``) was the first with the port delays on the built tree. It took about 19
minutes, 15 of them in detailed routing at 3.9 GB. The flow stopped once at clock-tree synthesis,
because the flow erases ``SDC_FILE`` before that step and the hook read it; the hook now finds the
constraint file beside itself, and the rerun went on from the placed design. ``make pnr-report``
gives these figures, the far-end hold taken by the final timing of commit ``f22daac`` on the same
routed design:

=========================  ===========================================================
Figure                     ``chj_ittage``
=========================  ===========================================================
Standard cells             3,489 (96 flop bits, 8 macros)
Area, utilization          4,492.1 um2, 40.9%
WC setup, worst and total  +535.7 ps, 0 ps
WC hold, worst and total   +101.4 ps, 0 ps
BC setup, worst and total  +888.7 ps, 0 ps
BC hold, worst and total   +25.1 ps, 0 ps
Far-end hold, WC and BC    +87.4 ps, +5.5 ps
DRC and antenna            0 and 0
Wire length                43,103 um
=========================  ===========================================================

The unit meets the target at both corners in its first attempt. Its worst setup path leaves a
table's macro through the response outputs (``o_resp``) with 535.7 ps. The tree reaches the
registers and macros between 61.3 ps (BC) and 125.7 ps (WC) after the clock port, so the far-end
hold check costs the outputs about 20 ps at BC.

The second layout of ``chj_btb`` (``make pnr UNIT=chj_btb`` at commit ``ecdd5cc``) has the banked
read path of the RTL of ``5ddf3bc`` and the port delays on the built tree. It took 52 minutes, 36
of them in detailed routing at 16.2 GB. ``make pnr-report`` gives these figures, the far-end hold again from the final timing of commit
``f22daac`` on the same routed design:

=========================  ===========================================================
Figure                     ``chj_btb``, second layout
=========================  ===========================================================
Standard cells             13,286 (135 flop bits, 16 macros)
Area, utilization          23,551.2 um2, 40.9%
WC setup, worst and total  +17.3 ps, 0 ps
WC hold, worst and total   +98.0 ps, 0 ps
BC setup, worst and total  +494.2 ps, 0 ps
BC hold, worst and total   +35.8 ps, 0 ps
Far-end hold, WC and BC    +75.0 ps, -34.4 ps (total -118.3 ps)
DRC and antenna            0 and 0
Wire length                374,705 um
=========================  ===========================================================

With the port pins that the flow picked after clock-tree synthesis, the unit meets the target at
both corners. The worst setup path runs from a macro's read data through the bank select, tag
compares and sort to ``o_resp`` (108 endpoints keep less than 250 ps). Two checks of the same
routed design miss. With each far register at the other end of the tree, hold at BC fails by
34.4 ps on ``o_resp``, because the hold repair never saw that case. With the pins picked again on
the routed tree, where a macro's clock pin (90.6 ps at BC) is reached before the register that
was first after clock-tree synthesis, WC setup is -1.0 ps on one ``o_resp`` endpoint. That figure
comes from the same hook run by hand on the final database, because the final timing cannot move
the pins (unsetting a port delay with a reference pin crashed OpenSTA there). This is the
second attempt at the unit, so its layout is left at these figures.

The third layout of ``chj_tage`` (``make pnr UNIT=chj_tage`` at commit ``ecdd5cc``) is the first on
the RTL with the use-alternate change, and the first of this unit with the port delays on the built tree. It
took 40 minutes, 29 of them in detailed routing at 15.6 GB. ``make pnr-report`` gives these
figures, the far-end hold from the final timing of commit ``f22daac`` on the same routed design:

=========================  ===========================================================
Figure                     ``chj_tage``, third layout
=========================  ===========================================================
Standard cells             18,509 (476 flop bits, 49 macros)
Area, utilization          21,948.1 um2, 40.9%
WC setup, worst and total  +130.5 ps, 0 ps
WC hold, worst and total   +105.2 ps, 0 ps
BC setup, worst and total  +639.7 ps, 0 ps
BC hold, worst and total   +27.7 ps, 0 ps
Far-end hold, WC and BC    -110.7 ps (total -10,419.6 ps), -197.6 ps (total -55,349.6 ps)
DRC and antenna            0 and 0
Wire length                375,481 um
=========================  ===========================================================

The unit meets the target in the checks that the flow repairs. Its worst setup paths are the walk
inputs into the macros' write data (130.5 ps) and the macros' read data to ``o_tage_resp``
(222.7 ps). The tree reaches the first register at 166.1 ps (BC) and the last macro at 527.1 ps
(WC), so the far-end check, which puts each far-side register at the other end of that skew, fails
hold at both corners at the ports. The earlier attempts' use-alternate path (``i_use_alt_upd``
to ``use_alt_r``, -163.2 ps after placement) no longer limits the unit.

The first layout of ``chj_ftq`` (``make pnr UNIT=chj_ftq`` at commit ``d431041``, on the RTL with the
shared squash function) placed 39,814 cells and its 54 register-file macros at 40% utilization and
stopped in global routing after 30 extra iterations with 301 overflows (GRT-0116), about 28 minutes
into the run. After clock-tree synthesis and its repair, setup at WC was -584.9 ps on 143
endpoints, the worst on ``o_fetch_req``. The tree reached the request array's macro at 209.7 ps (BC)
and a checkpoint macro at 470.8 ps (WC). The second attempt (commit ``cf3de68``) gives the unit a
utilization of 30% (``syn/config.mk``). It passed global routing (612,188 um of wire), and after
the repair that follows it setup at WC was -745.3 ps on 151 endpoints. Its worst path runs from
``i_mode`` through the unit to ``o_fetch_req``, a path through the unit that the budget of a unit
alone leaves 500 ps less the skew between its two reference pins, and that ``make sta-top`` times
whole from the mode register of ``chj_iso_ctrl``, where the release's ``make sta-top`` gives it
421.5 ps. A restart of the machine ended its detailed routing, and it was not run again, so the
unit has no routed figures. After two attempts the unit is left at these figures.

Mapping script
~~~~~~~~~~~~~~

Technology mapping runs abc with one of two scripts of the flow. The speed script
(``abc_speed.script``) repeats restructuring and delay mapping five times, and the area script
(``abc_area.script``, taken when ``ABC_AREA`` is 1) maps once. Placement repairs timing after
either. ``syn/config.mk`` sets ``ABC_AREA`` to 1 for ``make synth``, ``make synth-units`` and
``make sta-top``, because the speed script takes more than twice the CPU time on ``chj_corr`` for
similar slack on the small units. You can still select the speed script with ``ABC_AREA=0`` on the
make command line.

The table compares both scripts on the RTL of commit ``a241631`` (``make synth-units UNITS=...``
with ``ABC_AREA=0`` and ``ABC_AREA=1``), at the WC corner before placement. Time is the wall time
and CPU time of the two Yosys steps. The machine ran at a load average of 20 to 50 on 8 cores,
so the wall times are about two to three times the CPU times. The speed run of ``chj_corr`` was
stopped in abc after 34.5 minutes of wall time and 13.0 minutes of CPU time in abc alone, which is
more than twice the 6.0 minutes of CPU time that abc took in the area run.

================  ======  ===============  ==============  =============  ===============  =======  =========
Unit              Script  Wall time        CPU time        Registered ps  Input-output ps  Cells    Area um2
================  ======  ===============  ==============  =============  ===============  =======  =========
``chj_smt_arb``   speed   22 s             8 s                     823.2            -53.8      661       84.1
``chj_smt_arb``   area    16 s             7 s                     796.5            -77.9      703       85.6
``chj_iso_ctrl``  speed   52 s             17 s                    827.4            -90.5    3,136      423.2
``chj_iso_ctrl``  area    43 s             11 s                    852.4             -6.6    4,625      553.2
``chj_corr``      speed   over 38 min      over 14 min              none             none     none       none
``chj_corr``      area    20 min 46 s      8 min 11 s              421.6           -154.5  142,412   16,667.9
================  ======  ===============  ==============  =============  ===============  =======  =========

On the small units the registered slack of the two scripts differs by less than 30 ps. The area
script gave ``chj_iso_ctrl`` 47% more cells, and its input-output path gained 84 ps. The
``chj_corr`` area run holds 10,303 flop bits and 2 macros, and its registered paths keep more than
250 ps.

Whole-design synthesis
~~~~~~~~~~~~~~~~~~~~~~

``make synth`` maps the whole design in one Yosys run of the flow, with the units of
``CHJ_TOP_UNITS`` kept as modules and mapped one after another. It was not run on the release RTL,
because it took 1 h 47 min and more on earlier RTL, and ``make synth-units`` and ``make sta-top``
give the unit and block figures instead. Its last complete run was made on the RTL of commit
``766371c`` (the RTL of ``3522639``, before the port registers, the FTQ truncated-end arrays, the
learning stage of design review row 32 and the prediction-slot path changes). It took 1 h 47 min of
wall time: 16 min to read and canonicalize, 1 h 30 min of synthesis (29 min of it in ABC) and 1 min
to write the database, with 42 min of CPU time in all. The machine ran other builds at a load of 13
to 40 throughout. The figures below are of that commit, before placement (area in µm², macros
included):

=================  =========  ==========  ======  ========
Module             Cells      Flip-flops  Macros  Area
=================  =========  ==========  ======  ========
``chj_apb_regs``   23,327     2,770       0       3,038
``chj_bpu_top``    808        0           0       101
``chj_btb``        5,582      54          16      22,577
``chj_corr``       138,783    10,303      2       16,219
``chj_dep_pred``   102,626    8,913       6       13,740
``chj_ftq``        47,847     4,627       52      10,167
``chj_hist``       24,859     1,530       0       2,836
``chj_iso_ctrl``   4,720      415         0       563
``chj_ittage``     1,692      96          8       4,317
``chj_l0_btb``     30,140     4,752       0       4,266
``chj_pce``        64,640     5,715       0       7,878
``chj_pred_pipe``  11,149     1,317       0       1,371
``chj_ras``        51,324     6,372       0       6,413
``chj_smt_arb``    699        87          0       85
``chj_tage``       12,388     476         49      21,126
``chj_train``      58,150     6,850       0       7,314
Total              578,734    54,277      133     122,011
=================  =========  ==========  ======  ========

An earlier run with the area script, on the RTL of commit ``a241631``, was stopped after 24 minutes.
Generic synthesis and flop mapping of the whole hierarchy had taken 22 minutes (12 minutes of CPU
time), and abc, which maps the 16 modules one at a time in name order, had just started on
``chj_corr``, the fourth. That run gave no figures.

Gate-level simulation
---------------------

``make gls`` replays the port traffic of one unit of ``rtl/core`` on the unit's synthesized
netlist. The traffic is recorded on the RTL in a top-level test, which must pass against the model
as usual, so the expected value of every output in every cycle is what the RTL drove in that test.
You select the run with these variables:

==============================  ====================================================  =========================================================
Variable                        Meaning                                               Default
==============================  ====================================================  =========================================================
``GLS_UNIT``                    Module of ``rtl/core``                                ``chj_iso_ctrl``
``GLS_TEST``, ``GLS_SEED``      Top-level test and its seed                           ``straddle_mode_change``, 111
``GLS_CYCLES``                  Cycle watchdog of the recording run                   The test's line of ``dv/tests/top_tests.txt``, else 20,000
``GLS_ARGS``                    Further harness options, such as ``--program``        None
``GLS_NETLIST``                 Netlist to replay in place of the unit's synthesis    The unit's netlist from synthesis
``GLS_REPLAY_CYCLES``           Cycles replayed from the start of the trace           0, the whole trace
==============================  ====================================================  =========================================================

Every clocked unit of the recording harness carries the port recorder ``chj_gls_record``, so one
harness build records any unit. The bind file is written into the build folder by
``dv/gls/gen_gls.py`` from the module headers. Only the recorder of the unit named by
``+gls_unit`` writes its trace, one line per clock edge with the inputs and outputs that the unit
saw in the cycle that the edge ends. A unit with more than one instance (``chj_walk_step``) stops
the recording run, and ``chj_train_lane`` has no clock and no recorder.

The unit is then synthesized with the flow settings of ``make synth-units``, without the timing
step. When ``GLS_NETLIST`` names a netlist, such as a routed one, synthesis is skipped and that
netlist is replayed. ``gen_gls.py`` wraps the netlist for the testbench ``dv/gls/tb_gls.v``,
taking the port order from the RTL header and the port widths from the netlist, and it fails when
the two port lists differ. The testbench runs in Icarus with the ASAP7 cell models, and every flop
of the netlist starts unknown.

The don't-care table of the interface document decides which output bits are compared.
``gen_gls.py`` reads that table, and it fails when a row names a unit, port or qualifier that does
not exist or a cell that it cannot read. It finds the bits of each field and qualifier by building
a small Verilator helper from the packages, which sets the field alone in a zero value of the port
type, so a field that the struct does not have fails the build and the run. The bit masks go into
``chj_gls_masks.v`` in the unit's build folder. In every cycle the testbench masks a field only
while its qualifier is known to be 0, or while the qualifier is itself masked. A qualifier of
cycle "previous" is taken from the inputs of the trace and the outputs of the netlist in the cycle
before. From the first cycle after reset the run fails on any of these:

* a qualifier bit that is unknown while its field is not otherwise masked,
* an unknown bit in a listed field while its qualifier is asserted,
* an unknown bit of a field that the table does not list,
* a known bit that differs from the recorded value, outside the masked fields.

The first failing cycles are printed port by port with the expected value, the netlist value, the
highest bad bit and which of the four cases it is. The run ends with counts for each failing port
(cycles with an unknown bit outside and inside a qualified field, and cycles with a known bit that
differed, each with its bit mask) and, for every field element of the table, the number of
compared cycles in which it was masked.

The RAM macros that the wrappers of ``rtl/mem`` instantiate under synthesis run on the models of
``dv/gls/chj_gls_macros.v``, which only the replay compiles. The flow's own macro files cannot be
used, because some shapes are empty stubs and the others OR the write data into the stored word. A
model samples its inputs 1 ns before the rising edge, because the flops of the netlist have no
delay and their new values would otherwise race the macro's own sampling. It returns the addressed
word after the edge. A cycle without a read leaves X on the data output, which is what the
wrappers' poisoned output stands for in RTL simulation. The array starts unknown, so a read of a
word that was never written returns X. An enable or a write address that is unknown at an edge
makes the whole array unknown, and the model prints a line when that happens. It happens at the
first edge of every replay, before reset has reached the macro controls, and is harmless there. A
read of the row that a 1R1W macro writes at the same edge returns the old word, as in the wrappers'
behavioural memory.

Figures of release 1.0
~~~~~~~~~~~~~~~~~~~~~~

The release rows were replayed with ``make gls`` on commit ``97955b0``, in two passes that shared
one build folder. The first pass took one row for each of the 15 units of ``CHJ_TOP_UNITS`` and
for ``chj_pce_port``, ``chj_pce_launch`` and ``chj_corr_check``, four rows at a time. It took 17
minutes 12 seconds of wall time, 4 minutes 38 seconds of which built the recording harness. The
second pass took the other 57 rows that earlier commits had replayed before placement, three
units at a time with the rows of a unit one after another, and it took 22 minutes 39 seconds of
wall time. Together the two passes repeat every earlier row that needs no layout. Other
release runs, a second ``make synth-units`` among them, shared the machine during both passes.

``GLS_NETLIST`` was left at the unit's netlist before placement in the build folder, so ``make
gls`` ran its flow step before every replay. For ``chj_apb_regs``, ``chj_btb``, ``chj_corr``,
``chj_corr_check``, ``chj_dep_pred`` and ``chj_ftq`` that step synthesized the unit again from the
checkout of ``97955b0``. For the other twelve units it found current the netlists of the release's
``make synth-units`` run (see "Unit synthesis" above), which was made from a checkout of ``34ea72e``
with the same RTL. All 18 netlists were compared with those of a second ``make synth-units`` run
from the checkout of ``97955b0``. The six that ``make gls`` synthesized are identical to them byte
for byte, and the other twelve differ only in the checkout path named in their source attributes.

"Compared" counts the cycles after the first reset in which reset was not asserted. A row passes
when no compared cycle fails in one of the four ways above. A "Cycles" entry of the form "n of m"
replays the first n cycles of an m-cycle trace (``GLS_REPLAY_CYCLES``), because Icarus replays
the larger netlists slowly. The rows of ``readahead_contention`` took 555 seconds on ``chj_corr``
and 592 seconds on ``chj_dep_pred`` for 9,813 cycles, recording included. The length of every
trace, cut or not, is the cycle count of the recording run, which ``make gls`` prints from its
``record.log`` at the top of the row's log. The commit column names the commit of the RTL, the
replay scripts and the don't-care table.

The tests cover these cases. ``part_alias_16k`` runs both threads in partitioned mode (set by the
test) with 4 mispredicts of thread 0 and 3 of thread 1. ``readahead_contention`` runs
pre-computation chains, with 5,616 requests on the pre-computation port and 10,365 snoops of chain
loads, and also has 2 redirect inputs and a mode change. ``chains_redirect`` runs chains with
2,535 redirect inputs in its whole run. ``two_thread_redirect_retire`` runs both threads in shared
mode, with 2 mispredicts of each and their start redirects, and ``two_redirects`` has 1,181
redirect inputs, 50 cycles with redirects of both threads and 341 blocks sent again.
``bimodal_tenant`` has 9 mispredicts of thread 0 while it trains the bimodal table.
``part_flush_training`` runs in partitioned mode with FLUSH commands, ``hold_mutual`` runs 6,144
walk steps in shared mode, ``path_repair`` checks 15 repairs of thread 0 and
``straddle_mode_change`` changes the mode once. The program rows were recorded with
``GLS_TEST=program``, the seed and cycle watchdog of their line of ``dv/tests/program_tests.txt``
and ``GLS_ARGS`` holding its ``--program``, ``--core`` and ``--cover`` options, after ``make
perf`` had built the programs and their commit logs. ``pce_part_alias`` runs in partitioned mode
from its first cycle, with pre-computed targets, chains and redirects. ``vcall_list_random`` makes
virtual calls over a randomly ordered list with predecode redirects, and
``part_list_random_hostile`` runs ``vcall_list_random`` on thread 0 and ``hostile_alias`` on
thread 1 in partitioned mode.

==================  ====================================  ====  =================  ========  ======  ===========
Unit                Test                                  Seed  Cycles             Compared  Result  Commit
==================  ====================================  ====  =================  ========  ======  ===========
``chj_btb``         ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_btb``         ``pce_part_alias`` program              69   20,000 of 56,247    19,996  Pass    ``97955b0``
``chj_btb``         ``readahead_contention``               281              9,813     9,810  Pass    ``97955b0``
``chj_btb``         ``two_thread_redirect_retire``         161              6,545     6,541  Pass    ``97955b0``
``chj_tage``        ``bimodal_tenant``                     121              4,779     4,775  Pass    ``97955b0``
``chj_tage``        ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_tage``        ``pce_part_alias`` program              69   20,000 of 56,247    19,996  Pass    ``97955b0``
``chj_tage``        ``two_thread_redirect_retire``         161              6,545     6,541  Pass    ``97955b0``
``chj_ittage``      ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_ittage``      ``pce_part_alias`` program              69             56,247    56,243  Pass    ``97955b0``
``chj_ittage``      ``two_thread_redirect_retire``         161              6,545     6,541  Pass    ``97955b0``
``chj_ftq``         ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_ftq``         ``pce_part_alias`` program              69   20,000 of 56,247    19,996  Pass    ``97955b0``
``chj_ftq``         ``readahead_contention``               281              9,813     9,810  Pass    ``97955b0``
``chj_ftq``         ``two_redirects``                       41             27,103    27,098  Pass    ``97955b0``
``chj_pred_pipe``   ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_pred_pipe``   ``pce_part_alias`` program              69   12,000 of 56,247    11,996  Pass    ``97955b0``
``chj_pred_pipe``   ``two_thread_redirect_retire``         161              6,545     6,541  Pass    ``97955b0``
``chj_corr``        ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_corr``        ``pce_part_alias`` program              69   12,000 of 56,247    11,996  Pass    ``97955b0``
``chj_corr``        ``readahead_contention``               281              9,813     9,810  Pass    ``97955b0``
``chj_corr``        ``vcall_list_random`` program           10   12,000 of 28,088    11,996  Pass    ``97955b0``
``chj_train``       ``bimodal_tenant``                     121              4,779     4,775  Pass    ``97955b0``
``chj_train``       ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_train``       ``pce_part_alias`` program              69   12,000 of 56,247    11,996  Pass    ``97955b0``
``chj_train``       ``two_thread_redirect_retire``         161              6,545     6,541  Pass    ``97955b0``
``chj_l0_btb``      ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_apb_regs``    ``straddle_mode_change``               111              4,336     4,332  Pass    ``97955b0``
``chj_dep_pred``    ``chains_redirect``                    241   12,000 of 70,005    11,997  Pass    ``97955b0``
``chj_dep_pred``    ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_dep_pred``    ``pce_part_alias`` program              69   12,000 of 56,247    11,996  Pass    ``97955b0``
``chj_dep_pred``    ``readahead_contention``               281              9,813     9,810  Pass    ``97955b0``
``chj_dep_pred``    ``vcall_list_random`` program           10   12,000 of 28,088    11,996  Pass    ``97955b0``
``chj_pce``         ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_pce``         ``pce_part_alias`` program              69    8,000 of 56,247     7,996  Pass    ``97955b0``
``chj_pce``         ``readahead_contention``               281              9,813     9,810  Pass    ``97955b0``
``chj_iso_ctrl``    ``part_flush_training``                341             16,862    16,858  Pass    ``97955b0``
``chj_smt_arb``     ``hold_mutual``                        351             18,146    18,142  Pass    ``97955b0``
``chj_hist``        ``hist_squash_mix``                    472  20,000 of 377,899    19,996  Pass    ``97955b0``
``chj_hist``        ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_hist``        ``path_repair``                        201              4,785     4,781  Pass    ``97955b0``
``chj_ras``         ``path_repair``                        201              4,785     4,781  Pass    ``97955b0``
``chj_pce_port``    ``chain_scrub``                        381             95,359    95,357  Pass    ``97955b0``
``chj_pce_port``    ``chains_redirect``                    241             70,005    70,002  Pass    ``97955b0``
``chj_pce_port``    ``fsn_wrap``                           261             92,152    92,150  Pass    ``97955b0``
``chj_pce_port``    ``mode_transitions``                   271             38,876    38,873  Pass    ``97955b0``
``chj_pce_port``    ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_pce_port``    ``part_list_random_hostile`` program    35            201,132   201,128  Pass    ``97955b0``
``chj_pce_port``    ``pce_part_alias`` program              69             56,247    56,243  Pass    ``97955b0``
``chj_pce_port``    ``pcl_reset``                          231             42,022    41,995  Pass    ``97955b0``
``chj_pce_port``    ``readahead_contention``               281              9,813     9,810  Pass    ``97955b0``
``chj_pce_port``    ``reset_mid``                           81             31,694    31,665  Pass    ``97955b0``
``chj_pce_port``    ``vcall_list_random`` program           10             28,088    28,084  Pass    ``97955b0``
``chj_pce_launch``  ``chain_scrub``                        381             95,359    95,357  Pass    ``97955b0``
``chj_pce_launch``  ``chains_redirect``                    241             70,005    70,002  Pass    ``97955b0``
``chj_pce_launch``  ``fsn_wrap``                           261             92,152    92,150  Pass    ``97955b0``
``chj_pce_launch``  ``mode_transitions``                   271             38,876    38,873  Pass    ``97955b0``
``chj_pce_launch``  ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_pce_launch``  ``part_list_random_hostile`` program    35            201,132   201,128  Pass    ``97955b0``
``chj_pce_launch``  ``pce_part_alias`` program              69             56,247    56,243  Pass    ``97955b0``
``chj_pce_launch``  ``pcl_reset``                          231             42,022    41,995  Pass    ``97955b0``
``chj_pce_launch``  ``readahead_contention``               281              9,813     9,810  Pass    ``97955b0``
``chj_pce_launch``  ``reset_mid``                           81             31,694    31,665  Pass    ``97955b0``
``chj_pce_launch``  ``vcall_list_random`` program           10             28,088    28,084  Pass    ``97955b0``
``chj_corr_check``  ``chain_scrub``                        381             95,359    95,357  Pass    ``97955b0``
``chj_corr_check``  ``chains_redirect``                    241             70,005    70,002  Pass    ``97955b0``
``chj_corr_check``  ``fsn_wrap``                           261             92,152    92,150  Pass    ``97955b0``
``chj_corr_check``  ``mode_transitions``                   271             38,876    38,873  Pass    ``97955b0``
``chj_corr_check``  ``part_alias_16k``                     361              6,139     6,135  Pass    ``97955b0``
``chj_corr_check``  ``part_list_random_hostile`` program    35            201,132   201,128  Pass    ``97955b0``
``chj_corr_check``  ``pce_part_alias`` program              69             56,247    56,243  Pass    ``97955b0``
``chj_corr_check``  ``pcl_reset``                          231             42,022    41,995  Pass    ``97955b0``
``chj_corr_check``  ``readahead_contention``               281              9,813     9,810  Pass    ``97955b0``
``chj_corr_check``  ``reset_mid``                           81             31,694    31,665  Pass    ``97955b0``
``chj_corr_check``  ``vcall_list_random`` program           10             28,088    28,084  Pass    ``97955b0``
==================  ====================================  ====  =================  ========  ======  ===========

Every release row passed. In every compared cycle of every row, every output bit outside a masked
field was known and equal to the recorded value.

Note that a listed field is checked only in the cycles in which its qualifier is 1, so a field
whose qualifier is never 1 in a run is not checked by it. Each replay prints, for every field
element of the table, the number of compared cycles in which it was masked. Summed over the
release rows of their unit, these fields were masked in every compared cycle, so the release
replays did not check them at all:

* in ``chj_btb``, the fourth sorted hit (``o_resp.hits[3]``),
* in ``chj_tage``, the provider fields of branch slot 1 (``o_tage_resp.meta.slot[1]``), every
  training read of slot 1 (``o_tage_rdata[1]``) and the training read of table 6 of slot 0
  (``o_tage_rdata[0][5]``),
* in ``chj_train``, the BTB write of way 3 (``o_btb_wr.data[3]``), the TAGE writes of slot 1 and
  of tables 4 to 6 of slot 0 (``o_tage_wr.data`` and ``o_tage_wr.idx``), lane 0 of the PBT
  confidence updates (``o_conf_upd[0]``) and of the load-to-jalr records (``o_l2j_rec[0]``), and
  lane 1 of the use-alternate steps (``o_use_alt_upd[1]``),
* in ``chj_apb_regs``, the flush command fields (``o_flush_sel`` and ``o_flush_asid``),
* in ``chj_iso_ctrl``, the flop clear of thread 0 (``o_flop_clear[0].sel``).

Some other fields are checked in only a few cycles. The training reads of tables 1 to 5 of slot 0
in ``chj_tage`` are checked in 1 to 6 cycles, the BTB write of way 2 in ``chj_train`` in 1 cycle,
the flop clear of thread 1 in ``chj_iso_ctrl`` in 3 cycles, and the PBT targets of ``chj_corr``
(``o_s2_targets``) in 32 cycles for the simple target and 233 for the lookahead target, all of them
in the program rows. The masks hide the unknown values that failed the replays before the table
was applied (RAM read data after a cycle without a read, and registers without reset before their
first load, in ``chj_btb``, ``chj_tage``, ``chj_ittage``, ``chj_ftq``, ``chj_pred_pipe``,
``chj_corr`` and ``chj_train``), and the release rows find those bits unknown only while their
qualifier is 0.

The don't-care table has no row for ``chj_hist``, ``chj_pce_port``, ``chj_pce_launch`` and
``chj_corr_check``, so every output bit of theirs is compared in every compared cycle.
``chj_pce_launch`` holds no flop, so its replay checks its mapped logic alone.
``part_alias_16k`` starts no chain, so it replays the engine idle in partitioned mode.
``pce_part_alias`` and ``part_list_random_hostile`` are the partitioned rows with chains,
``chains_redirect`` aborts chains on redirects, ``mode_transitions`` changes the mode under
traffic, and ``pcl_reset`` and ``reset_mid`` reset the block during the run. The cycles in reset
are not compared. The release traces of ``chj_corr_check`` are identical to those of its earlier
replays, whose analysis found that only the program rows bring it PBT hits. In the other tests it
returns no usable result, no wait and no event, so its match, wait and event logic is checked by
the three program rows alone, and no row has a waiting block of thread 1.

Replays of the isolation fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``chj_hist`` and ``chj_iso_ctrl`` were replayed again with ``make gls`` on commit ``3746704``, whose
RTL is that of ``b622090``. The rows of each unit ran one after another and the two units side by
side, while other runs shared the machine. Building the recording harness took 4 minutes 42 seconds.
The first ``make gls`` of each unit synthesized it, and the later rows found that netlist current.
For ``chj_hist`` this was a replay of the first 2,000 cycles of ``hist_tenant_change_shared``, which
passed and took 60 seconds, and for ``chj_iso_ctrl`` it was the ``straddle_mode_change`` row. Both
netlists equal those of a second synthesis in another checkout of ``3746704``, except for the
checkout path in their source attributes. The wall time is that of one ``make gls``, recording
included, and no trace was cut. ``chj_ftq`` and ``chj_ftq_entries`` were not replayed, because their
RTL is not final, and ``chj_train_write`` changed only in its assertions.

==================  ==============================  ====  =======  ========  ======  =======  ===========
Unit                Test                            Seed  Cycles   Compared  Result  Wall s   Commit
==================  ==============================  ====  =======  ========  ======  =======  ===========
``chj_hist``        ``hist_tenant_change_shared``    562    5,980     5,976  Pass         15  ``3746704``
``chj_hist``        ``hist_tenant_change_single``    561    3,942     3,938  Pass         11  ``3746704``
``chj_hist``        ``hist_tenant_start_single``     551    3,971     3,967  Pass         13  ``3746704``
``chj_hist``        ``hist_tenant_start_shared``     553    6,051     6,047  Pass         15  ``3746704``
``chj_hist``        ``hist_tenant_older_single``     571    4,709     4,705  Pass         14  ``3746704``
``chj_hist``        ``hist_tenant_older_shared``     572    6,679     6,675  Pass         18  ``3746704``
``chj_hist``        ``hist_fold_leak_single``        581    8,054     8,050  Pass         39  ``3746704``
``chj_hist``        ``hist_fold_leak_shared``        582   10,161    10,157  Pass         32  ``3746704``
``chj_hist``        ``hist_squash_mix``              472  354,056   354,052  Pass      1,377  ``3746704``
``chj_hist``        ``part_alias_16k``               361    6,139     6,135  Pass         12  ``3746704``
``chj_hist``        ``path_repair``                  201    4,785     4,781  Pass         18  ``3746704``
``chj_iso_ctrl``    ``straddle_mode_change``         111    4,336     4,332  Pass         28  ``3746704``
``chj_iso_ctrl``    ``reuse_quiesce_chains``         551   13,183    13,179  Pass          7  ``3746704``
``chj_iso_ctrl``    ``reuse_quiesce_chains``         552   13,239    13,235  Pass          6  ``3746704``
``chj_iso_ctrl``    ``reuse_flush_chains``           561   13,165    13,161  Pass          4  ``3746704``
``chj_iso_ctrl``    ``reuse_restart_epoch``          571    7,705     7,701  Pass          4  ``3746704``
``chj_iso_ctrl``    ``hist_tenant_change_single``    561    3,942     3,938  Pass          3  ``3746704``
``chj_iso_ctrl``    ``asid_flush_tenant``            321    8,032     8,028  Pass          5  ``3746704``
``chj_iso_ctrl``    ``asid_reuse``                   171  122,673   122,669  Pass         58  ``3746704``
``chj_iso_ctrl``    ``chains_context``               251   78,872    78,868  Pass         43  ``3746704``
``chj_iso_ctrl``    ``replay_full``                   21    9,838     9,833  Pass          7  ``3746704``
``chj_iso_ctrl``    ``mode_transitions``             271   38,876    38,873  Pass         16  ``3746704``
``chj_iso_ctrl``    ``part_flush_training``          341   16,862    16,858  Pass          6  ``3746704``
``chj_iso_ctrl``    ``hist_squash_mix``              472  354,056   354,052  Pass         90  ``3746704``
==================  ==============================  ====  =======  ========  ======  =======  ===========

Every row passed. In every compared cycle, every output bit outside a masked field was known and
equal to the recorded value. The longest row, ``hist_squash_mix`` on ``chj_hist``, took 22 minutes
57 seconds for its 354,056 cycles. A copy of the ``reuse_restart_epoch`` trace with one bit of
``o_epoch`` flipped, and one of the ``hist_tenant_change_shared`` trace with one bit of ``o_hist``
flipped, each failed its replay in exactly that cycle.

The new behaviour was counted in the recorded traces. In the ``chj_hist`` rows, each
``hist_tenant_start`` and ``hist_tenant_change`` row clears the histories of thread 0 11 times
(``i_repair[0].clear``), each ``hist_fold_leak`` row 14 times and each ``hist_tenant_older`` row
51 times. ``hist_squash_mix`` clears thread 0 1,763 times and thread 1 1,719 times in 11,418
repairs, ``part_alias_16k`` clears each thread once and ``path_repair`` clears thread 0 once.
``chj_hist`` has no row in the don't-care table, so every bit of ``o_hist`` is compared in the
cycles after each clear.

In the ``chj_iso_ctrl`` rows, ``reuse_restart_epoch`` restarts one selective walk until the thread
has 256 queue clears, and ``o_epoch`` steps once. That row checks the flop clear of thread 0
(``o_flop_clear[0].sel``), which no release row checked, in 256 cycles, and all the rows together
check it in 297 cycles and the flop clear of thread 1 in 10. ``hist_tenant_change_single`` has 11
context changes (``o_ex_ctx_change``) for 6 start redirects, and ``hist_squash_mix`` has 3,482
context changes for as many start redirects of both threads. Replay redirects reach the unit in
``mode_transitions`` (74), ``replay_full`` (9), ``asid_reuse`` and ``chains_context`` (one each),
but each of them carries the privilege of its thread's context and the ASID that the map holds at
the thread's current context ID. No row therefore has a replay that the rule keeps out of the map
or the context, so that rule is checked only in RTL simulation.

Replays of the final FTQ
~~~~~~~~~~~~~~~~~~~~~~~~

``chj_ftq`` was replayed again with ``make gls`` on commit ``d8f4118``. Its FTQ sets the history
clear in its repairs, marks the blocks that were in flight at a clear, and reads the mark of a
mispredicted block from the held truncation. The ``chj_ftq`` rows ran one after another in one
build folder, while the ``ftq.sby`` bounded proof and other runs shared the machine. The first row
built the recording harness (4 minutes 46 seconds) and synthesized the unit (29 seconds), so its
wall time includes both, and the later rows found that netlist current. The wall time is that of
one ``make gls``, recording included. Because the whole ``dense_redirects`` trace was expected to
take more than 25 minutes, its first 250,000 cycles were replayed first (``GLS_REPLAY_CYCLES``) and
passed in 881 s. The whole trace was then replayed, and that row is the one below.

``chj_ftq_entries`` is a clocked module of ``rtl/core`` with its own recorder, so ``make gls``
accepts it as ``GLS_UNIT`` and synthesizes it alone. It was replayed on six of the same tests, its
rows one after another beside the ``chj_ftq`` rows, so that at most two replays ran at a time. Its
first row includes the unit's own synthesis.

===================  ==============================  ====  =======  ========  ======  ======  ===========
Unit                 Test                            Seed  Cycles   Compared  Result  Wall s  Commit
===================  ==============================  ====  =======  ========  ======  ======  ===========
``chj_ftq``          ``hist_tenant_older_shared``     572    6,679     6,675  Pass       351  ``d8f4118``
``chj_ftq``          ``hist_tenant_older_single``     571    4,709     4,705  Pass        20  ``d8f4118``
``chj_ftq``          ``hist_fold_leak_shared``        582   10,161    10,157  Pass        45  ``d8f4118``
``chj_ftq``          ``hist_tenant_change_shared``    562    5,980     5,976  Pass        20  ``d8f4118``
``chj_ftq``          ``dense_redirects``              181  492,712   492,709  Pass     1,628  ``d8f4118``
``chj_ftq``          ``redirects``                     11   76,897    76,895  Pass       443  ``d8f4118``
``chj_ftq``          ``mode_transitions``             272   49,597    49,595  Pass       246  ``d8f4118``
``chj_ftq_entries``  ``hist_tenant_older_shared``     572    6,679     6,675  Fail        51  ``d8f4118``
``chj_ftq_entries``  ``hist_tenant_older_single``     571    4,709     4,705  Fail        19  ``d8f4118``
``chj_ftq_entries``  ``hist_fold_leak_shared``        582   10,161    10,157  Fail        24  ``d8f4118``
``chj_ftq_entries``  ``hist_tenant_change_shared``    562    5,980     5,976  Fail        13  ``d8f4118``
``chj_ftq_entries``  ``redirects``                     11   76,897    76,895  Fail       117  ``d8f4118``
``chj_ftq_entries``  ``mode_transitions``             272   49,597    49,595  Fail        60  ``d8f4118``
===================  ==============================  ====  =======  ========  ======  ======  ===========

Every ``chj_ftq`` row passed. In every compared cycle, every output bit outside a masked field was
known and equal to the recorded value. Summed over the seven rows, every field element of the
don't-care table for ``chj_ftq`` was compared in at least 3,182 cycles (the fields of snoop lane
1). A copy of the ``hist_tenant_older_single`` trace with ``o_repair[0].clear`` flipped in
one repair (cycle 3,676) failed its replay in exactly that cycle, on that bit alone.

``redirects`` and ``hist_tenant_older_single`` run in single-thread mode throughout.
``mode_transitions`` spends 19,800 compared cycles in single-thread mode, 14,682 in shared mode and
15,113 in partitioned mode, and it is the only row with partitioned traffic. The other rows run in
single-thread mode for their first 4,097 compared cycles and in shared mode after that. The clear
bit (``o_repair[*].clear``) has no row in the don't-care table, so it is compared in every compared
cycle. The traces hold these repairs, counted as cycles
with ``o_repair[t].valid`` set:

==============================  ====  ================  ================  ================  ================
Test                            Seed  Thread 0 repairs  Thread 0 clears   Thread 1 repairs  Thread 1 clears
==============================  ====  ================  ================  ================  ================
``hist_tenant_older_shared``     572                98                51                 0                 0
``hist_tenant_older_single``     571                98                51                 0                 0
``hist_fold_leak_shared``        582                43                14                 0                 0
``hist_tenant_change_shared``    562                34                11                 0                 0
``dense_redirects``              181             3,528             1,112             4,608             1,110
``redirects``                     11             1,214                70                 0                 0
``mode_transitions``             272               100                 4                45                11
==============================  ====  ================  ================  ================  ================

Every ``chj_ftq_entries`` row failed, and none of them shows a fault of the design. The don't-care
table has no row for this unit, because its outputs are internal to the FTQ, so every output bit
is compared in every cycle. Two outputs hold unknown bits in cycles in which the FTQ does not use
them: the presented truncation (``o_pres_trunc``), which is the truncation RAM's read data after a
cycle without a read or at a row not written since reset, and the snoop context
(``o_snoop_ctx``), whose entry flops have no reset. These two ports account for every failing
cycle. No known bit differed from the recorded value in any row, and every other output was known
and equal in every compared cycle. This includes the clear mark of each thread's held truncation
(``o_trunc_mark``), which is set in 20 cycles of each ``hist_tenant_older`` row and 2 cycles of
``redirects``, for thread 0 only. The ``chj_ftq`` rows above replay the same logic inside the FTQ
netlist, where the fetch request is compared in every cycle and the snoop context only while its
qualifier is set, and no unknown bit reaches those ports. A replay of ``chj_ftq_entries`` alone
cannot pass until its internal outputs are qualified.

During these runs ``make gls`` ended with status 0 when its ``vvp`` replay was stopped with
SIGTERM, and the log then had no verdict line. The target now keeps the replay's output in
``replay.log`` of the unit's build folder and fails unless it holds the ``gls: PASS`` line.

Routed netlists
~~~~~~~~~~~~~~~

No layout was run on the RTL of this release (see "Layout of single units" above), so the
replays of the routed netlists (``6_final.v`` of each layout, passed as ``GLS_NETLIST``) were not
run again and keep the commits at which they were taken. The layout column names the commit of
each layout's RTL.

======================  ============  ==============================  ====  ======  ========  ======  ===========
Netlist                 Layout RTL    Test                            Seed  Cycles  Compared  Result  Commit
======================  ============  ==============================  ====  ======  ========  ======  ===========
``chj_btb`` first       ``657d008``   ``part_alias_16k``               361   6,139     6,135  Pass    ``db7b663``
``chj_btb`` second      ``5ddf3bc``   ``two_thread_redirect_retire``   161   6,545     6,541  Pass    ``ecdd5cc``
``chj_ittage``          ``5ddf3bc``   ``chains_redirect``              241  70,005    70,002  Pass    ``ecdd5cc``
``chj_tage`` third      ``ecdd5cc``   ``two_thread_redirect_retire``   161   6,545     6,541  Pass    ``ecdd5cc``
``chj_hist`` third      ``c9f75b2``   ``path_repair``                  201   4,785     4,781  Pass    ``16e909f``
``chj_hist`` third      ``c9f75b2``   ``part_alias_16k``               361   6,139     6,135  Pass    ``16e909f``
======================  ============  ==============================  ====  ======  ========  ======  ===========

The ``chj_hist`` rows compared every output bit without the don't-care table, and the tap, filler
and decap cells of that netlist take their empty modules from ``empty.v``. The other rows used the
table's masks. The whole block has not been replayed, either before or after placement.

Earlier findings
~~~~~~~~~~~~~~~~

The replays of earlier commits found these faults, which the release rows no longer show.

* The first replay of ``chj_iso_ctrl`` found ``o_asid_map`` unknown in every cycle after reset,
  because the ASIDs of the map had no reset. Commit ``3fa43e3`` resets them with their valid bits.
* The first replays of ``chj_pce_port`` found ``o_pcl_req`` and ``o_transfer_idx`` unknown in
  every idle cycle, because the presented request and the request queue had no reset. Since
  commit ``00ffcc2`` an idle port drives zeros on both, as the interface document states.
* At commit ``13a9c8d`` the ``chj_corr`` program rows failed on unknown PBT target bits of
  ``o_s2_targets`` alone, because the target arrays are read for every s1 request, also at rows
  that no completion has written since reset, and the table then qualified the targets by that
  read. Commit ``a886bd4`` qualifies each target by a usable result of its kind.
* At commit ``13a9c8d`` three ``chj_dep_pred`` rows (``chains_redirect`` and both programs) failed
  on unknown values that began in a confidence bit of the launch read and spread through a
  learning write into the link arrays and ``o_rd_grant``. Synthesis had built the bit from both
  polarities of an old confidence read from a row never written since reset, which the cell
  models make unknown although the bit is 1 for every value. The RTL does not depend on those
  contents, because its ports recorded with zero and with random initial state agree outside the
  don't-care table. Commit ``44cacfe`` clears the confidence of every invalid way before the
  update uses it, which changes no port, and the three rows passed from that commit on.

Mutants
-------

``dv/mutants/mutants.tsv`` is the table of one-line RTL faults. Each row names the unit, the file
and line, whether the line is control or data logic, the operator, the old and new text, and the
test that must fail on a copy of the repository with the fault applied. That test is a make target
(``test-hist``, ``test-ras``, ``test-corr``, ``test-ftq``) or one test of a suite that ``make test``
runs whole: ``top NAME SEED CYCLES`` (a line of ``dv/tests/top_tests.txt``), ``prims CASE`` or
``ftq NAME``. ``dv/mutants/draw_mutants.py`` draws the lines with ``shuf`` and picks each fault from
a fixed list of operators, and it only ever appends rows. The table holds 30 rows: 18 for the units
that landed first (FTQ against its testbench, the primitives and RAM wrappers against theirs, the
other core units against top-level tests) and 12 for the history, TAGE, ITTAGE, return-stack,
dependence predictor, pre-computation and correspondence units as they landed. Four rows whose lines
were gone were replaced by new draws of the same kind: row 9 of the FTQ by row 19, drawn over all
the units of the first draw, row 12 of the FTQ by row 32, row 3 of the BTB's rank adder by row 33
when the BTB's sort lost its adders, and row 29 of the engine's link choice by row 34 when the chain
read and the launch lookahead came to share one link pick. The comment lines of the table give each
draw and each removed row.

A row whose statement moved, also into another file such as a split-off unit or the package, is
moved with ``draw_mutants.py --relocate``. ``dv/mutants/run_mutants.sh`` applies each selected row
to its own copy and runs its test there. It finds the old text at the row's line, or, when the
line holds other text, at the one line of the file that holds exactly the old text, and it reports
a row whose text it cannot place as "line gone", which fails the run. A row whose top-level
test is not a line of ``dv/tests/top_tests.txt`` fails too. A top-level row starts from a copy of
the harness that ``make test-top`` left and verilates its mutated copy with the same flags.
Verilator writes every generated file again, so ``dv/mutants/verilate_reuse.sh`` gives each file
that is equal to the harness's own the harness's time stamp, and make compiles only the files that
the fault changed (2 to 4 of the 42 for most faults, all of them when the fault changes the
design's header), without C++ optimization. A row that does not build or runs past its time-out
(900 s by default, ``-t``) is not counted as killed.

Row 34 was run alone with ``dv/mutants/run_mutants.sh --no-baseline 34`` against the whole
``make test-top`` list on the RTL of commit ``d431041``. It was killed by ``random_init`` seeds 91
to 93 and ``pcl_reset_answer`` seed 232, which start the engine's port from random or mid-run
state, so it names ``random_init`` seed 91. A first whole-list run reported every line as a kill,
because the runner read the verdicts in start order and counted a test as failed when the next one
started before its verdict line, which happens whenever the harness runs several tests at once. The
runner now matches each verdict to its test by name and seed. The tests that the other rows name
were each confirmed on their own by ``make mutants``, which runs one test per row.

In the ``.ci/run`` of the release, on commit ``e78bd6d``, whose RTL is that of ``97955b0``,
``make mutants MUTANT_FLAGS=--no-baseline`` killed all 30 rows, each by the test that its row
names, in 312 s with eight rows at a time on an otherwise idle machine. The ``.ci/run`` on commit
``5e445ae``, whose RTL is that of ``b622090``, and on commit ``f088ef4``, whose RTL is that of
``5f75ff6``, killed all 30 rows as well.

Results
-------

Apart from the CI runs, the performance runs, the flow runs, the gate-level runs, the proofs, the
coverage figures and the mutant runs above, this document describes the tests and records no
results. The README gives the measured figures and the known issues.
