Chojnice-BPU architecture
=========================

Chojnice-BPU is a decoupled branch prediction unit. In every cycle it can choose one thread,
predict one block of up to 32 bytes for it and write the block into the fetch target queue (FTQ).
From the FTQ the blocks go to the instruction cache. A block stays in the FTQ until the core
retires it, so its checkpoint is there for a redirect and its metadata is there for training.

A fast L0 BTB predicts each block in the cycle it starts (stage s0), so a taken branch that hits
in the L0 costs no bubble. The main BTB and the direction and target predictors deliver their
result two stages later (s2). When s2 disagrees with the L0, it overrides the L0 prediction and
the thread loses two cycles. A dependence-based pre-computation engine computes indirect-call
targets ahead of the calls, after the method of *Improving Virtual Function Call Target Prediction
via Dependence-Based Pre-Computation* (sections 3.1 to 3.4).

The ports, their contracts and the registers are specified in the interface document. Every rule
that can change a prediction is stated below exactly, so that you can write the reference model
from it.

``chj_bpu_top`` registers the redirect, retire and snoop ports before any unit sees them. In this
document the cycle of a redirect, a retire record or a snoop is the cycle in which the units see
the registered copy, one cycle after it was presented at the port. The register cuts the
boundary's input budget off the range checks, whose results reach the FTQ pointers, the pipeline,
the dependence predictor, the engine and the correspondence unit in the same cycle.

Build status
------------

Every unit below exists in RTL and follows this document.

=================  =========================================================================  ==========
Unit               Owns                                                                        Status
=================  =========================================================================  ==========
``chj_bpu_top``    Port registers and wiring                                                   built
``chj_pred_pipe``  Stages s0 to s2, thread PC registers, next-line path, override, FTQ write   built
``chj_l0_btb``     64-entry block predictor in flops                                           built
``chj_btb``        Main BTB in RAM, hit sorting                                                built
``chj_tage``       Bimodal base, tagged tables, provider and alternate                         built
``chj_hist``       Global and path histories, folded histories, checkpoint and repair         built
``chj_ittage``     Indirect target tables on path history                                      built
``chj_ras``        Per-thread return stacks with exact repair                                  built
``chj_dep_pred``   Producer windows and the dependence table                                   built
``chj_pce``        Chain table, launch, address generators, stride table, load port           built
``chj_corr``       POT, PBT, confidence, FSN wraparound scrub                                  built
``chj_ftq``        Per-thread queues, issue, squash and replay, retire, storage                built
``chj_train``      Retire records to table updates, write scheduling                           built
``chj_smt_arb``    Thread choice for prediction, write and cache slots                         built
``chj_iso_ctrl``   Modes, quiesce, clean and selective walks, ASID map, flush commands         built
``chj_apb_regs``   Registers and event counters                                                built
=================  =========================================================================  ==========

``chj_bpu_top`` places the fifteen units above once each. Five of them are split further:
``chj_ftq`` into ``chj_ftq_ptrs`` (one per thread), ``chj_ftq_entries``, ``chj_ftq_issue`` and
``chj_ftq_retire``, ``chj_train`` into two ``chj_train_lane``, ``chj_train_queue`` and
``chj_train_write``, ``chj_dep_pred`` into ``chj_dep_window``, ``chj_dep_learn`` and
``chj_dep_table``, ``chj_pce`` into ``chj_pce_stride``, ``chj_pce_launch`` and ``chj_pce_port``,
and ``chj_corr`` into ``chj_corr_pot``, ``chj_corr_pbt`` and ``chj_corr_check``. Every RAM sits in
``chj_ram_1p`` or ``chj_ram_1r1w``. The BTB, TAGE and ITTAGE step their selective walks through
``chj_walk_step``, the engine picks its lowest requests with ``chj_prio_enc``, and
``chj_clear_check`` holds only assertions on the flop clears of a selective walk.

Parameters
----------

The package ``chj_bpu_pkg`` holds every parameter and every struct that crosses a unit boundary.

=======================  =======  ============================================================
Parameter                Value    Meaning
=======================  =======  ============================================================
``NUM_THREADS``          2        Hardware threads
``VA_WIDTH``             39       Sv39 virtual address, PCs are ``VA[38:1]`` (``PC_W`` = 38)
``FETCH_BYTES``          32       Fetch window, 16 halfword slots
``FSN_W``                16       Fetch sequence number per thread
``FTQ_DEPTH``            64       FTQ entries, 32 per thread in the SMT modes
``RETIRE_LANES``         2        Retire records per cycle
``SNOOP_LANES``          2        Snooped loads per cycle
``EPOCH_W``              8        Walk epoch per thread
``L0_ENTRIES``           64       L0 BTB entries, ``L0_TAG_W`` = 16
``BTB_SETS, BTB_WAYS``   1024, 4  Main BTB, ``BTB_TAG_W`` = 17
``ALLOC_FILTER_DEPTH``   4        BTB allocation filter per thread
``BR_SLOTS``             2        Conditional branches a block can predict
``BIM_ROWS``             2048     Bimodal rows
``TAGE_TABLES``          6        Tagged tables of ``TAGE_ROWS`` = 1024 per slot, 12-bit entry tags
                                  (``TAGE_TAG_W`` = 11 hashed bits and one index bit)
``GHR_LEN``              512      Global history buffer bits
``PHR_W``                64       Path history bits
``ITTAGE_TABLES``        4        Tables of ``ITTAGE_ROWS`` = 256, ``ITTAGE_TAG_W`` = 10
``RAS_DEPTH``            32       Committed stack and speculative queue per thread
``CID_W``                3        Context ID, eight per thread
``PRODUCER_WINDOW``      16       Producer window per thread
``DEP_SETS, DEP_WAYS``   64, 4    Dependence table
``LEARN_QUEUE_DEPTH``    8        Learning queue per thread, ``LEARN_URGENT`` = 4
``CHAINS``               8        Chain table entries, ``CHAIN_LOADS`` = 4 loads per chain
``STRIDE_ENTRIES``       32       Stride table
``POT_ENTRIES``          32       POT entries of ``POT_INSTANCES`` = 8 instances
``PBT_ENTRIES``          32       PBT entries
``PCL_TAG_W``            4        Pre-computation request tag
``PCL_QUEUE_DEPTH``      2        Pre-computation request queue per thread
``LAUNCH_PER_LANE``      2        Chains launched per snoop lane and cycle
``ADDR_GENS``            2        Address generators
``UPDATE_QUEUE_DEPTH``   4        Training updates per thread
``WALK_ROWS``            2048     Clean walk length
``CREDIT_WINDOW``        32       Credit window, ``CREDIT_MIN`` = 15 (45%, rounded up)
=======================  =======  ============================================================

Units and what passes between them
----------------------------------

====================================  ========================  ==================================================
Struct                                From and to               Content
====================================  ========================  ==================================================
``slot_grant_t``                      arbiter to most units     Prediction, write and walk slots of the cycle
``pred_req_t``                        pipe to RAM tables        s0 read request (thread, context, PC, mode, history)
``l0_resp_t``, ``l0_wr_t``            L0 and pipe               s0 lookup result per thread, s2 training write
``btb_resp_t``                        BTB to pipe               s1 sorted hits, way summaries, jalr candidate
``bim_resp_t``                        bimodal to pipe           s1 row, its index and per-slot tag match
``tage_resp_t``, ``ittage_resp_t``    TAGE, ITTAGE to pipe      s1 directions, target and their metadata
``ras_pred_t``, ``ras_ckpt_t``        RAS to pipe               s2 return-stack prediction, pointers for the checkpoint
``ftq_wr_t``                          pipe to FTQ               s2 block with request fields, checkpoint, metadata
``redirect_in_t``                     ports to FTQ, iso ctrl    Redirect before the range check
``fetch_req_t``                       FTQ to ports              Presented fetch request
``redirect_t``                        FTQ to every unit         Accepted redirect with its context (kept for a replay)
``retire_t``                          ports to FTQ              Retire record
``train_rec_t``                       FTQ to train, RAS         Accepted record with the block's metadata
``btb_wr_t``, ``bim_wr_t``            train to tables           Whole-row writes
``tage_rd_t``, ``tage_wr_t``          train to TAGE             Allocation reads and whole-entry writes
``ittage_rd_t``, ``ittage_wr_t``      train to ITTAGE           Allocation reads, control and target writes
``use_alt_upd_t``                     train to TAGE             Use-alternate counter step per retire lane
``walk_t``                            iso ctrl to tables        Walker step
``flop_clear_t``                      iso ctrl to flop tables   Flop clear of a selective walk
``ctrl_t``, ``status_t``, ``err_t``   registers and units       Control, status and error flags
``events_t``                          units to registers        Per-thread event increments
``snoop_t``                           ports to FTQ, dep pred    Snooped load
``snoop_chk_t``                       FTQ to dep pred           P0 check of a snoop and its block's context
``launch_rec_t``                      dep pred to pce           Snoop in P1 for the launch and the stride table
``l2j_rec_t``                         train to dep pred         Retired indirect jump for load-to-jalr learning
``dep_rd_req_t``, ``dep_link_t``      pce and dep pred          Shared-port read request and the links it returns
``pcl_req_t``, ``pcl_rsp_t``          pce and ports             Pre-computation load request and response
``chain_info_t``                      pce to corr               Chain table summary for the wait rule
``pce_complete_t``                    pce to corr               Completion written into the PBT and POT
``pce_s1_req_t``                      pipe to corr              s1 jalr candidate of the block
``pce_s2_resp_t``                     corr to pipe              s2 check result, wait request and miss cause
``pce_s2_push_t``                     pipe to corr              Block written in s2, for the POT push
``pbt_conf_upd_t``                    train to corr             PBT confidence update per retire lane
``ckpt_t``                            pipe to FTQ               Checkpoint before each block
``repair_t``                          FTQ to hist, RAS          Checkpoint and redirect one cycle after a redirect
``meta_t``                            pipe to FTQ to train      Training metadata of a block
====================================  ========================  ==================================================

Storage
~~~~~~~

Every array of more than 4,096 bits sits behind ``chj_ram_1p`` or ``chj_ram_1r1w``, and so does
every array of 32 rows or more whose accesses one read port and one write port can serve. In
synthesis a wrapper builds its array from ASAP7 macros when the array has more than 4,096 bits,
because the flow refuses a larger inferred memory, or when it has 32 rows or more and its flops
would take more area than the macros. A flop is counted at 0.5 um\ :sup:`2` with its share of the
write and read muxes, and a macro at its footprint with a 2 um halo plus 250 um\ :sup:`2`, which
favours fewer and larger macros. Both wrappers take this choice and the macro shape from one
function of ``chj_ram_pkg``. Other arrays stay in flops behind the same wrapper. The read is
synchronous, so the read address must be known one cycle before the data is used, and a write to the
row being read in that cycle must be forwarded by the user wherever this document says that the
write is seen. The ASAP7 macros are single-ported with no write mask, so a row is always written
whole from data that the writer already holds. A table that would need a partial write is split into
narrower arrays.

Valid bits, and every field that a flop clear, a walk clear, a squash or a scrub tests in all rows
in one cycle, stay in flops. So do arrays that are searched, or read or written more than once,
in one cycle. The arrays of 32 rows or more are held as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Array (unit)
     - Rows x bits
     - Storage and reason
   * - Main BTB (``chj_btb``)
     - 4 x 4 x 256 x 70
     - ``chj_ram_1p`` macros, four banks per way. One s0 read or one training or walk write per
       cycle
   * - Bimodal and TAGE tagged tables (``chj_tage``)
     - 2,048 x 11, 2 x 6 x 1,024 x 24
     - ``chj_ram_1p`` macros, as the BTB
   * - ITTAGE control and targets (``chj_ittage``)
     - 4 x 256 x 20, 4 x 256 x 38
     - ``chj_ram_1p`` macros, as the BTB
   * - FTQ request, checkpoint, metadata and truncated-end arrays (``chj_ftq``)
     - See the FTQ storage table
     - ``chj_ram_1r1w`` macros
   * - PBT targets (``chj_corr_pbt``)
     - 2 x 32 x 38
     - ``chj_ram_1r1w`` macros, one per result. Both are read in s1 at the candidate's index and
       used in s2, and a completion writes one of them. A completion to the s1 entry in the s1
       cycle is forwarded into s2
   * - PBT keys (``chj_corr_pbt``)
     - 32 x 125
     - Flops. Every result's O FSN and O slot are tested against each squash and scrub, and the
       s1 read of the O PCs feeds the POT lookup in the same cycle
   * - POT (``chj_corr_pot``)
     - 32 x 184
     - Flops. Searched on (O PC, context) by both s1 lookups and the completion, and every list
       takes its drops, scrub and push in one cycle
   * - Dependence table links (``chj_dep_table``)
     - 3 x 64 x 120
     - ``chj_ram_1r1w`` macros, one copy per read port (launch lane 0, launch lane 1, shared
       port), each written whole by the one learning write. Every read takes its address from
       flops one cycle before its data is used, and the write of that cycle to the same set is
       forwarded (see the dependence table). The valid bits (64 x 4) and the contexts (64 x 4 x
       6) stay in flops for the clean-walk and flop clears
   * - Return stacks (``chj_ras``)
     - 2 x 32 x 45, 2 x 32 x 52
     - Flops. Two retired calls write two committed entries of a thread in one cycle, the read
       for the next s2 block is formed for both s2 outcomes, a repair reads a queue link in the
       cycle it is used, and a flop clear tests every context
   * - L0 BTB (``chj_l0_btb``)
     - 64 x 74
     - Flops. Fully associative, and the hit's payload is used in the lookup cycle
   * - Global histories (``chj_hist``)
     - 2 x 512 x 1
     - Flops. Every table's leaving bits are read and up to two bits written per cycle
   * - Stride table (``chj_pce_stride``)
     - 32 x 95
     - Flops. Both snoop lanes read it in P1 and P2 and update it in P2, and a flop clear tests
       every context
   * - FTQ per-entry fields (``chj_ftq_entries``)
     - 64 x 18
     - Flops. The range checks read the slots, and the snoop checks the context, in the cycle
       in which the FSN arrives. Both retire lanes and the presented block read the end slot and
       the flags in one cycle, and a selective walk sets every stale bit, and a history clear
       every clear mark, of its thread in one cycle
   * - Use-alternate counters (``chj_tage``)
     - 64 x 4
     - Flops. A flop clear resets the counters of every covered context
   * - Event counters (``chj_apb_regs``)
     - 2 x 40 x 32
     - Flops. Every counter can count in every cycle
   * - Credit histories (``chj_smt_arb``)
     - 2 x 32 x 1
     - Flops. Shifted every cycle

Producer windows (16 entries per thread), learning queues (8), update queues (4) and the chain
table (8) have fewer than 32 rows and stay in flops.

Threads and contexts
--------------------

Each thread has a started flag, a PC register ``pc_r``, a context register ``ctx_r`` and three
FSN counters in the FTQ: head (oldest unretired block), issue (next block for the instruction
cache) and tail (next FSN to assign). A context ``ctx_t`` is {thread, privilege, context ID} (6
bits). After reset the flag and the counters are 0 and ``ctx_r[T]`` is {T, user, 0}.

A start redirect of thread T accepted in cycle c is applied after the retire records of cycle c.
It squashes every in-flight block of T (tail and issue take the value of head), discards T's
blocks in s0, s1 and s2 in cycle c (the s2 block of T is not written into the FTQ), sets started,
loads ``pc_r`` with the new PC and loads ``ctx_r`` with {T, priv, cid(asid)}.

Every execute redirect of kind mispredict or start sets ``ctx_r[T]`` from its privilege and
ASID. A replay and a predecode redirect never change the context, and a replay neither looks up
nor changes the ASID map, because its blocks keep the contexts that they were predicted in. An
accepted execute mispredict or start is a context change when its kind is start, when its {priv,
cid} differs from ``ctx_r[T]``, or when its ASID misses T's map (a new or reused context ID, which
may equal the current one).

ASID map
~~~~~~~~

Each thread maps ASIDs to context IDs through eight entries {valid, asid}, where the entry index
is the context ID. An execute mispredict or start redirect looks up its ASID in its thread's map
in the same cycle.
On a hit it uses that context ID. On a miss it takes the lowest invalid entry, or else the entry
at the thread's 3-bit victim pointer, which advances by one after each reuse. The map changes
only when the redirect is accepted. Reset makes every entry invalid and the victim pointers 0.
Walks clear neither the map nor the victim pointers.

A reuse gives the redirect the reused context ID at once. The map entry takes the new ASID and
``ctx_r[T]`` takes {T, priv, v} at the end of the acceptance cycle a, and the redirect acts on the
FTQ, the histories and the return stack as any other. It also requests a selective walk of thread
T and context ID v in cycle a (see modes, quiesce and walks), so T predicts nothing from a+1 until
that walk has ended, and then predicts in the new context. Two exceptions apply:

* In the drain cycle q of a clean walk and while the clean walk runs, a reuse requests no walk.
  T then has no block in flight, no snoop in P1 or P2 and no chain, and the clean walk clears
  every table before T predicts again. A reuse under ``quiesce`` before the drain cycle requests
  its walk as at any other time, and the drain waits for that walk.
* While a selective walk of T is pending or running, a reuse restarts it as a walk of the whole
  thread T, which covers both context IDs.

Slot arbitration
----------------

``chj_smt_arb`` gives each cycle's prediction slot to one thread, either for a prediction or for
one of its training writes. It decides from the register state at the start of cycle c. It never
looks at the redirects, retire records or stall hints of cycle c. The stall hint of each thread
is registered (``stall_r[T]``, 0 after reset), so the choices of cycle c see the hints presented
in c-1.

A thread T can predict (``pred_ok[T]``) when all of these hold:

* it is started,
* ``pred_enable[T]`` is set (no walk and no quiesce),
* it is not recovering,
* its occupancy (tail minus head) plus its valid blocks in s1 and s2 is below its share,
* its live return-stack entries plus its valid blocks in s1 and s2 are at most 30 (see return
  stacks).

``chj_smt_arb`` receives the count of each thread's valid blocks in s1 and s2 as
``i_pipe_inflight`` (0 to 2) and forms both sums itself. The share is 64 for thread 0 in
single-thread mode and 32 per thread in the other modes. A thread is recovering only in cycle
c+1 after a mispredict or start redirect of that thread was accepted in cycle c. A replay never
makes a thread recover. In single-thread mode only thread 0 is considered.

``write_request[T]`` is set when T's update queue is not empty, no clean walk is running and no
selective walk of T is pending or running. ``walk_request[T]`` is set while a selective walk of T is
running and its next step has not been granted. ``two[T]`` is set when T has a walk request, or a
write request whose head update needs a two-cycle slot. Such a request is held while the other
thread is close to its guarantee, that is while the other thread is considered, meets every
condition of ``pred_ok`` apart from the hold (``pred_free``) or has a non-empty update queue or a
walk request, and has ``count`` at or below 16. When both threads have ``two`` set and each is
close, so that each would hold the other, only the thread that ``last_winner`` does not name is
released, which is the thread that would win a contested cycle by alternation. The other thread
stays held. ``want[T]`` is ``pred_ok[T]``, ``write_request[T]`` or ``walk_request[T]``, except that
a held thread wants nothing and predicts nothing, so that the other thread's count rises above 16
and the two-cycle slot can start. The released thread's first cycle is therefore not contested and
leaves ``last_winner`` as it is.

Each thread has a 32-bit shift register of the last 32 cycles. Its bit for a cycle is 1 when that
cycle was charged to the thread, that is when the thread predicted, when one of its writes was
done, when one of its walk steps read or wrote, or when a clean walk ran. ``count[T]`` is the
number of ones, and ``urgent[T]`` is ``want[T]`` with ``count[T]`` at or below 15.

In the single-thread and shared modes, a thread that wants in every cycle of a window of 32
cycles is charged at least 15 of them. A held thread wants nothing, so a window that contains a
held cycle of T guarantees T nothing. Charges from before a window leave the count one at a
time, so a thread that wants every cycle is held at the bound but never below it, and the
guarantee needs the bound itself to count as urgent. A thread that wants in every cycle of a
window is charged in every cycle that the other thread is not, so the two counts add up to at
least 32 and the two threads are never urgent together. The second cycle of a two-cycle slot is
not arbitrated, so such a slot starts only while the other thread is at 17 or more, or wants
nothing because it is held or has no request. Either way it never brings a thread that wants
below 15.

The hold cannot deadlock. At most one thread is held in a cycle, and the released thread of the
mutual case has a request that it can start at once. A thread stays held only while the other
thread is close, and a close thread wants in every cycle except during a clean walk (which
charges both threads) and the two pending cycles of its own selective walk, so its count passes
16 within a bounded number of cycles and the held thread is released.

When only one thread wants, it wins. When both want, the cycle is contested:

#. If exactly one is urgent, it wins.
#. Otherwise, if exactly one has ``stall_r`` set, the other wins.
#. Otherwise the thread that did not win the previous contested cycle wins. The register
   ``last_winner`` resets to thread 1, so thread 0 wins the first contest. Only contested cycles
   update it.

If the winner W has ``walk_request[W]`` set, the cycle is the first cycle of a walk step of W.
Otherwise, if W has ``write_request[W]`` set, the cycle is a write slot for W. In both cases no
thread predicts. A walk step, and a write slot for an update that allocates in TAGE or ITTAGE,
last two cycles (see two-cycle write slots). Otherwise W predicts. While a clean walk runs no slot
is granted, and every clean walk cycle is charged to both threads through ``i_walk_charge``,
whose two bits are set together in every clean walk cycle. ``pred_ok[T]`` is also false
while T waits for a chain (see the wait rule).

The prediction slot decides which L0 result of the same cycle is used, so the decision is
arranged for a short path from the start of the cycle to ``pred_tid``:

* The FTQ keeps each thread's occupancy in a register of its own, loaded with the next tail
  minus the next head, so the share compare starts at a flop.
* ``pred_ok[T]`` is formed with the two ``pred_free`` flags last. With its own flag set, a thread
  is close exactly when its count allows, so only the partner's flag is left inside the hold term.
* ``pred_tid`` is the thread with ``pred_ok`` that the tie would pick when both have it. A
  contested cycle has both threads wanting, so the tie (urgent, stall hint, alternation) reads
  only registers. In partitioned mode it is the owner of the cycle. ``pred_tid`` equals the
  predicting thread whenever ``pred_valid`` is set, and it has no meaning otherwise.
* The L0 is looked up with the ``pc_r`` and ``ctx_r`` of both threads in every cycle, and
  ``pred_tid`` selects the finished s0 prediction for the histories and the s1 registers. Each
  ``pc_r[T]`` takes its own thread's s0 prediction, so there ``pred_tid`` only enables the load.

Partitioned mode
  Even cycles belong to thread 0 and odd cycles to thread 1, counted from cycle 0 after reset (a
  one-bit register that resets to 0 and toggles every cycle). Nothing is contested and no credit,
  hold or ``last_winner`` rule applies. In an own cycle of T, the first that applies of these is
  granted to T: the write cycle of T's walk step, the first cycle of a walk step when
  ``walk_request[T]`` is set, the second cycle of T's two-cycle write slot, a write slot when
  ``write_request[T]`` is set, a prediction when ``pred_ok[T]`` is set. The second cycle of a
  two-cycle slot that starts in own cycle e is e+2, and e+1 belongs to the other thread. A cycle
  that T does not use stays unused, and every granted cycle is charged to T.

Prediction pipeline
-------------------

A block of thread T passes s0, s1 and s2 in consecutive cycles.

s0 (cycle c)
  The granted thread's ``pc_r`` is looked up in the L0 BTB with ``ctx_r[T]``. On a hit the s0
  prediction is the entry's ``block_pred_t``. On a miss it is the default: end slot 15, end rvc 0,
  end type none, not taken, next PC ``{window + 1, 4'b0}``, history count 0 and history bits 0.
  ``pc_r[T]`` takes the s0 next PC at the end of c. The read request ``pred_req_t`` goes to the
  BTB, the bimodal table and the TAGE and ITTAGE tables in cycle c. The
  block's context is ``ctx_r[T]`` as it is in s0. Only a mispredict or start changes ``ctx_r[T]``,
  and it discards T's blocks in s1 and s2.

s1 (cycle c+1)
  The RAM data returns, and the BTB compares and sorts its hits.

s2 (cycle c+2)
  The final prediction is formed and compared with the s0 prediction carried along. If any field
  of ``block_pred_t`` differs, the s2 block overrides. T's blocks in s0 and s1 are squashed,
  ``pc_r[T]`` takes the s2 next PC, and T can be granted again in c+3. The block that is not
  squashed is written into the FTQ with FSN = ``tail[T]``, and tail advances at the end of c+2.

A mispredict or start redirect of T accepted in cycle c discards T's blocks in s0, s1 and s2 of
cycle c. None of them writes the FTQ, trains the L0 or overrides. ``pc_r[T]`` takes the redirect's
new PC. The priority on ``pc_r[T]`` in a cycle is: a redirect, then an override of T in s2, then
the s0 next PC of a T block in s0. A wait squash in s2 (see the wait rule) acts as an override
here. A T block in s0 in the cycle of T's override or redirect is
squashed, so that slot is lost. A replay does not touch the pipeline.

L0 BTB
~~~~~~

The L0 has 64 entries in flops, each {valid, ctx, tag, ``block_pred_t``}, with ``tag =
l0_tag(start pc)``::

  l0_tag(pc) = pc[15:0] ^ pc[31:16] ^ {10'b0, pc[37:32]}

A lookup hits when the entry is valid, its context equals the lookup context and its tag equals
``l0_tag(pc)``. The lowest hitting index wins. The tag is a 16-bit hash of the whole PC rather than a
full tag, because s2 checks every block and a false L0 hit costs only an override.

No two valid entries ever hold the same context and tag, so at most one entry hits and the RTL
selects the hitting entry without a priority chain (``a_one_match`` checks this for the lookup of
each thread in every simulation). The L0 looks up the PC of each thread in every cycle. A lookup
changes no state, so only the result of the granted thread matters. An entry is allocated only for a block whose own lookup missed. The writes that land
between that lookup and the block's override in s2 come from the other thread, whose context
differs, because an override squashes the thread's younger blocks. A rewrite of a hit entry keeps
its context and tag, and every mode change clears the L0.

The L0 is written from s2 in cycle c only when a block that is not squashed overrides. If the
block's s0 lookup hit, the entry it hit (index recorded at s0) is overwritten with {1, ctx,
l0_tag(start pc), s2 prediction}. Otherwise an entry is allocated at the lowest invalid index, or
else at the index of a 6-bit round-robin pointer, which then advances by one. A write in cycle c
is visible to a lookup in c+1. Reset and every cycle of a clean walk clear every entry and the
pointers. In partitioned mode entries 0 to 31 belong to thread 0 and 32 to 63 to thread 1. A
lookup of T looks at T's half only, and an allocation takes the lowest invalid index of T's half,
or else index {T, ``l0_ptr[T]``}, where ``l0_ptr[T]`` is a 5-bit round-robin pointer of T that
then advances. The 6-bit pointer of the other modes is a separate register and is left alone.

Final prediction in s2
~~~~~~~~~~~~~~~~~~~~~~

Let p be the start PC and s = p[3:0] its slot. The BTB gives its hits at slots at or above s,
sorted by slot, with only the lowest way kept at equal slots. Counter i of the bimodal row belongs
to the i-th conditional hit. A hit whose type is none or 7 keeps its place in the sort but is
skipped by the walk. The other hits are walked in order, with n the number of conditional hits
seen so far:

* An unconditional hit ends the block. It is taken, and the next PC is its target.
* A conditional hit takes direction ``ctr[n][1]``, where a row that is not valid or whose context
  differs from the block's reads ``2'b10`` for both counters. It sets ``hist_dir[n]`` to that
  direction and ``hist_cnt`` to n+1. If taken, the block ends here with the hit's target. If not
  taken and n was 1, the block ends here, not taken, with next PC ``p_window*16 + slot + (rvc ? 1
  : 2)`` in halfwords, carried into the window. Otherwise the walk continues.
* When no hit ends the block, it falls through like the L0 miss default, with ``hist_cnt`` and
  ``hist_dir`` from the conditional hits seen.

The end slot, end rvc and end type are those of the ending hit. A fall-through block has end type
none, end slot 15 and end rvc 0. The request length is given by ``req_length`` as in the
interface document.

The direction of conditional hit n comes from TAGE slot n (which falls back to the bimodal
counter above), and the target of an ending hit is chosen in this order:

============================  ==========================================================================================
End type                      Target source, first that applies
============================  ==========================================================================================
return                        Return-stack prediction, then BTB target
jalr, indirect call           Pre-computation result that is used, then ITTAGE provider, then BTB target
call, jal, conditional        BTB target
============================  ==========================================================================================

Main BTB
--------

The BTB has 1024 sets of 4 ways. Each way is split into four banks of 256 sets (set bits 9:8
select the bank), one ``chj_ram_1p`` of 256 x 70 bits each, which is one macro. An entry
(``btb_entry_t``) holds valid, a 17-bit tag, the context, the slot, rvc, the branch type and the
38-bit target. With w = pc[37:4] the window::

  btb_set(pc, tid, mode) = w[9:0]                      single and shared
                         = {tid, w[8:0]}               partitioned
  btb_tag(pc)            = {w[9], w[25:10] ^ {8'b0, w[33:26]}}   17 bits, every mode

An entry hits when it is valid, its tag matches and its context equals the block's. The s1
response gives every way's summary {valid, hit (tag and context, any slot), slot, rvc, type}, and
the hits at slots at or above the start slot, sorted by slot with ties to the lower way, packed to
the front, with the unused positions invalid. It also gives the jalr candidate, the slot of the
first unconditional hit of that order when that hit is a jalr or an indirect call. The BTB finds it
from the pairwise slot compares rather than from the sorted positions, so the correspondence
lookups of s1 do not wait for the sort.

The s1 logic runs on the read data of every bank, and only the payload passes a bank multiplexer.
Each bank compares against its own copy of the lookup key (tag, context and start slot), which is
loaded only by a lookup that reads that bank. A one-hot copy of the read bank, zero in a cycle
without a lookup, is part of every tag compare, so only the read bank has hits. Each bank then
sorts its own hits and the four results are merged by an OR. A kept hit's position is the number of
distinct hit slots below its slot. The BTB tests every group of ways from the slots alone (all
below the way's slot, no two the same) and ANDs in the hit bits at the end, so the hit bits pass an
AND-OR and no adder on their way to the output multiplexer.

Each way's array is written alone by its write-enable bit. A write in cycle c is visible to a
read in c+1. Reads happen only in s0 of a prediction slot and writes only in write slots and walk
cycles, so they never meet. Training rules are under training.

The low 16 tag bits fold the 24 window bits above w[9], so two branches of one context alias
only when those bits fold to the same value. Tag bit 16 holds w[9], the bit that the partitioned
set gives up for the thread, so two branches 16 KiB apart keep separate entries in a thread's
half. In the other modes it repeats a set bit, which does no harm.

Bimodal base
------------

The bimodal table has 2048 rows ``bim_row_t`` {valid, ctx, ctr[1:0]} (11 bits) in one
``chj_ram_1p``::

  hash            = pc[9:0] ^ pc[19:10]
  top             = pc[20] in single-thread mode, ctx.tid otherwise
  bim_index(pc)   = {top, hash[9:1], ctx.priv != U}

The lookup counter for slot i is ``row.ctr[i]`` when the row is valid and its context equals the
block's, and ``2'b10`` otherwise. ``bim_resp_t`` gives the index, the raw row and a per-slot tag
match.

Training uses a saturating 2-bit counter, +1 on taken and -1 on not taken. The written row starts
from the metadata row. If that row did not match the block's context, it starts from {valid 1,
block ctx, both counters ``2'b10``}. Every retired conditional branch of the block that maps to
counter 0 or 1 is applied. A retired conditional at slot ``cond_slot[i]`` with ``cond_valid[i]``
maps to counter i, and any other conditional leaves the row alone. The row is written once at the
block end, and only if at least one retired conditional was applied and the result differs from
the metadata row. A block without a trained conditional therefore never writes the bimodal table,
so first-touch straight-line code costs no write slots.

Because the rows carry the full context tag, a tenant never reads a counter that another tenant
trained. A mismatch reads the reset value, and selective flushes clear matching rows.

TAGE tagged tables
------------------

Six tagged tables T1 to T6 use global histories of L = 8, 16, 32, 64, 128 and 256 bits. Each table
has 1024 rows per branch slot, kept as one ``chj_ram_1p`` of 1024 x 24 bits per table and slot, so
a slot's entry is written without the other slot's. An entry ``tage_entry_t`` is {valid, tag (12
bits), ctx, ctr (3 bits), u (2 bits)}.

Let h[0] be the newest global history bit and define the fold of width W over the last L bits::

  F(W, L) = XOR over i in 0..L-1 of (h[i] << (i mod W))

Each table keeps three folds in registers (``tage_fold_t``): ``idx`` = F(10, L), ``tag`` = F(11,
L) and ``tag2`` = F(9, L). For table j and the block's start PC p::

  hash_j = p[9:0] ^ p[19:10] ^ idx
  idx_j  = hash_j                                   top bit replaced by tid in partitioned mode
  tag_j  = {hash_j[9], p[10:0] ^ tag ^ (tag2 << 2)} 12 bits, every mode

When a bit b enters the history, every fold of width W over L bits becomes ``rotl1(fold ^
(h[L-1] << ((L-1) mod W))) ^ b`` within W bits, where h[L-1] is the oldest bit of the old window.
The indices are formed in s0 from the s0 history of the block (``pred_req_t.hist``), so the
tables are read in s0 and the data returns in s1. Tag bit 11 keeps the index hash bit that
partitioned mode replaces by the thread, and repeats an index bit in the other modes. With 11
hashed tag bits a foreign row of the same context matches in about one compare in 2,048, which
the counter and useful bits absorb.

For branch slot i, table j hits when the entry at (j, i, idx_j) is valid, its tag equals tag_j and
its context equals the block's. The provider is the hitting table with the longest history. The
alternate is the next longest hit, and its direction is its ``ctr[2]``, or the bimodal direction
when there is no second hit. Without a provider the direction is the bimodal direction. With a
provider, the provider is weak when its ctr is 3 or 4 and its u is 0. A weak provider gives the
alternate direction when the use-alternate counter of the block's context has bit 3 set, and otherwise every
provider gives its ``ctr[2]``. Direction i of the block is that of slot i, and it is used for the
i-th conditional hit of the s2 walk.

Each context (thread, privilege and context ID, 64 values) has a 4-bit use-alternate counter, 8
after reset and after every clean walk, so that one tenant's training never changes another
tenant's choice between provider and alternate. A selective walk sets the counters of the
contexts that its selection covers to 8 in its flop-clear cycle. The metadata records per slot the provider valid flag and table, its ctr and u and the alternate
direction, and per table the index and tag of the block.

Training for a retired conditional that maps to slot i (``cond_valid[i]`` and ``cond_slot[i]``
equal to its slot) with outcome o:

#. With a provider in table j, its ctr moves toward o (saturating at 0 and 7). If the provider's
   direction (``ctr[2]`` as recorded) differed from the alternate direction, u is incremented when
   the provider's direction equals o and decremented otherwise (saturating at 0 and 3). The entry
   {1, tag_j, ctx, ctr, u} is written if ctr or u changed.
#. With a weak provider whose direction differed from the alternate direction, the use-alternate
   counter of the block's context is incremented when the alternate direction equals o and decremented
   otherwise (saturating at 0 and 15). This is done in the training stage of the record (c+1
   for a record accepted in c), lane 0 before lane 1, whatever the write slots, and a block in
   s1 in c+2 reads the new value. TAGE forms the final directions in s1.
#. If the final direction ``cond_dir[i]`` differs from o and there is no provider or the provider
   is not T6, the block's update takes a two-cycle write slot. In its first cycle the entries of
   slot i at the recorded index of every table longer than the provider (all six without a
   provider) are read. In its second cycle the shortest of them with u = 0 is written {1, tag_m,
   ctx, o ? 4 : 3, 0}. If none has u = 0, each of them is written back with u - 1.
#. The bimodal row is trained as described above in every case.

Both slots of one block are handled in the same write slot, and their arrays are separate. The
provider write of a slot goes to a table shorter than any allocation write of that slot, so the
two never meet. A failed allocation decrements the useful counters of the candidates, so no
periodic reset of u is needed.

Histories and repair
--------------------

Each thread has a 512-bit circular global history buffer with a 9-bit pointer that points to the
next bit to write, a 64-bit path history and the six table folds. ``hist_ckpt_t`` holds the
pointer, the path history and the folds. After reset every bit, pointer and fold is 0. The buffer
itself is never part of a checkpoint.

A block updates its thread's history with its prediction ``block_pred_t`` and start PC:

* the global history takes ``hist_cnt`` bits, ``hist_dir[0]`` first, each written at the pointer,
  which then advances, and every fold takes each bit by the rule above,
* when the block is taken, the path history shifts left by two and takes ``end_slot[1:0] ^
  next_pc[1:0]`` in its low two bits (``next_pc`` is a halfword address, so these are target
  bits 2:1).

The s0 block of the granted thread updates the history at the end of s0 with its s0 prediction.
An override in s2 sets the thread's history to the block's checkpoint (carried with the block from
s0) updated with the s2 prediction. A redirect of the thread in the same cycle suppresses both.

An override or a wait in s2 squashes the s0 block of its thread in the same cycle, and the
override or wait then sets the history alone. The history unit still receives that s0 block's
update, because only a redirect gates the s0 update at its inputs, and it gives the override or
wait of the same thread priority. This keeps the correspondence check out of the s0 update path,
and every history register takes the same value as if the s0 update had been suppressed.

The override valid settles only after the correspondence check of the same cycle, so the history
unit forms both next states of each thread before it arrives. One is the thread's own update (a
repair, its s0 block or no change) and the other is the override or wait update, applied to the
checkpoint and to the thread's buffer. The override valid then drives only a 2:1 select in front
of each history register.

The checkpoint ``ckpt_t`` of a block is written into the FTQ with the block. It holds the
history and the return-stack pointers before the block, and the block's own window and predicted
conditionals (``cond_cnt`` = ``hist_cnt``, and ``cond_slot`` and ``cond_dir`` of the first
``cond_cnt`` conditional hits of the s2 walk). The buffer holds 512 bits, more than the longest
history (256) plus two bits for each of 64 in-flight blocks and the three blocks in s0 to s2 (390
bits in all), so a repair only moves the pointer, and the old bits that a repaired fold drops
are still in the buffer. A block whose checkpoint was taken before a clear of its thread is never
restored, because it carries the clear mark.

A mispredict or start redirect of T accepted in cycle c reads a checkpoint from the FTQ in cycle c.
In cycle c+1 the FTQ presents ``repair_t`` for T, and T's history and return stack take the
repaired state at the end of c+1. T is not granted in c+1, so it predicts again in c+2 with it.

The histories never carry state from one context into another. A mispredict or start redirect
of T clears them instead of restoring them when it is a context change, or when it is a
mispredict (predecode or execute) at a block f that carries the FTQ's clear mark. The FTQ then
presents ``repair_t`` with ``clear`` set in c+1, and at the end of c+1 T's whole buffer, pointer,
path history and folds take their reset value, the checkpoint of a context's first block. In
that cycle the FTQ sets the clear mark of every block of T that is in flight, and a block written
into the FTQ later has its mark clear. A mispredict of T accepted in c+1 already finds these
blocks marked, so it clears too. A marked block was predicted before the clear, so its
checkpoint refers to buffer bits that the clear removed, and a restore from it could move bits of
another context into the folds. Because the buffer is cleared too, no bit of the old context
leaves a history window into a fold later. T's blocks in s0 to s2 were discarded in c and T is not
granted in c+1, so no s0 update, override or wait of T meets the clear. The return stack is
repaired as below in every case, because its entries carry context tags.

* Mispredict at (f, k) that does not clear: restore f's checkpoint. Then the global history takes, in slot order,
  ``cond_dir[i]`` for each i below ``cond_cnt`` with ``cond_slot[i]`` below k, and then the
  redirect's taken bit if its type is conditional. If the redirect is taken, the path history
  takes ``k[1:0] ^ new_pc[1:0]`` whatever the type. The return stack then takes k's effect: a push
  of return address ``window*16 + k + (rvc ? 1 : 2)`` for a call or indirect call, a pop for a
  return.
* Mispredict at (f, k) that clears: the histories are cleared, and the return stack takes f's
  checkpoint and k's effect as above.
* Start: the histories are cleared. The return stack takes the head block's checkpoint when T
  has a block in flight after the retire records of cycle c, with nothing applied, and keeps its
  state otherwise (it changes only with blocks written into the FTQ, so it is then exact). The T
  block in s0 in cycle c makes no update, because the redirect suppresses it.
* Replay: nothing, because no block is predicted again.

After every mispredict redirect that does not clear, the history and the return stack equal a
replay of the surviving path from the checkpoint.

ITTAGE
------

Four tables use path histories of 4, 8, 16 and 32 taken branches, that is the low n = 8, 16, 32
and 64 bits of the path history. Each table has 256 rows in two ``chj_ram_1p`` arrays, a target
array (38 bits) and a control array ``ittage_ctrl_t`` {valid, tag (10 bits), ctx, conf (2 bits),
u (1 bit)}, so that a confidence update does not rewrite the target. With p the block's start PC
and ``G(W, n)`` the XOR of the W-bit chunks of the low n path bits, the last chunk zero-extended::

  hash_j = p[7:0] ^ p[15:8] ^ G(8, n_j)
  idx_j  = hash_j                                  top bit replaced by tid in partitioned mode
  tag_j  = {hash_j[7], p[16:8] ^ G(9, n_j)}        10 bits, every mode

The indices come straight from the path history of the s0 request, so ITTAGE needs no folds.
The hashed part of the tag has 9 bits, because a false hit only costs a target misprediction that
training repairs. Tag bit 9 keeps the index hash bit that partitioned mode replaces by the thread.

The provider is the hitting table (valid, tag and context match) with the longest history, and
its target is the ITTAGE prediction. ITTAGE predicts blocks that end in a jalr or an indirect
call, and never a return. The metadata records the index and tag of every table and the
provider's table, conf and u.

Training uses a retired jalr or indirect call with ``block_end`` set that is not a return. ITTAGE
is graded on its own prediction. When the block used no pre-computation, the branch was
mispredicted when the block was redirected at its slot. When the block used a pre-computation,
s2 records whether ITTAGE agreed, that is whether it had a provider whose target equals the used
result's target, and the branch counts as mispredicted unless ITTAGE agreed and the block was not
redirected at its slot. ITTAGE therefore keeps learning the calls that pre-computation covers only
part of the time. With a provider in table j:

* Not mispredicted: conf is incremented (saturating at 3) and u is set.
* Mispredicted with conf 0: the target array takes the retired target, and u is cleared.
* Mispredicted with conf above 0: conf is decremented and u is cleared.

The control entry {1, tag_j, ctx, conf, u} is written only when it changed. When the branch was
mispredicted and there is no provider or the provider is not the last table, the update takes a
two-cycle write slot. Its first cycle reads the control entries of the longer tables (all four
without a provider). In the second cycle the shortest table m with u = 0 takes the control entry
{1, tag_m, ctx, 0, 0} and the retired target. If none has u = 0, each of them has u = 1 and is
written back with u cleared, so that a later allocation can take it.

Return stacks
-------------

Each thread has a committed stack of 32 entries, updated at retire, and a speculative queue of 32
entries. A committed entry is {valid, return address, ctx}. A queue entry is {valid, return
address, ctx, link}, where link is the top and its flag before the push.

The speculative state of a thread is ``ras_ckpt_t``: the top (6-bit queue index with lap bit)
and its flag ``top_valid``, the allocation pointer ``alloc`` (6 bits) and the depth (6 bits). A
bottom pointer (6 bits) marks the oldest queue entry whose push has not retired. An index x is
live when ``(x - bottom) mod 64 < (alloc - bottom) mod 64``. ``top_valid`` says that the top names
a live queue entry, and at the end of every cycle it is cleared when the top is no longer live, so
a top that a retired push left behind can never look live again after the lap bit wraps. After
reset every pointer, flag and depth is 0, the queue and the stack are invalid, and ``cdepth`` and
``cvalid`` below are 0.

Prediction in s2 reads the state that the s2 block of the previous cycle left. For a block ending
in a return with speculative depth d:

* if ``top_valid`` is set, the queue entry at the top is read,
* otherwise committed entry ``(d - 1) mod 32`` is read, and only when ``(cdepth - d) mod 64 <
  cvalid``.

The return-stack prediction is valid when an entry was read, is valid and has the block's context.

A block written into the FTQ in s2 (not squashed) changes the state at the end of the cycle:

* A block ending in a call or indirect call (taken, end slot e) pushes. Queue entry ``alloc``
  takes {1, ``window*16 + e + (rvc ? 1 : 2)``, the block's ctx, link {``top_valid``, top}},
  top becomes ``alloc`` with ``top_valid`` set, and ``alloc`` and the depth increment.
* A block ending in a return pops. With ``top_valid`` set, the top takes the entry's link, and
  ``top_valid`` is the link's flag and whether the link is live. Otherwise the top is unchanged.
  The depth decrements.

A link or a checkpoint top that was live when it was stored is never more than 32 entries behind
the bottom when it is used again, so the live test on it is exact. A restored checkpoint takes
``top_valid`` from the checkpoint and the live test.

A mispredict repair applies k's push or pop the same way on top of the restored checkpoint, with
the window of f. The pushed entry takes the thread's context register as it is in c+1, that is as
the mispredict left it.

Every retire record accepted by the FTQ in cycle c updates the committed stack at the end of
c+1, also while a walk runs and whatever its epoch, lane 0 first. A record that trains nothing
(a selective walk of its thread pending or running in c+1, or an epoch other than the thread's)
moves the pointers as below but writes its entry with valid 0, so that a block predicted before
a walk cannot put back an entry that the walk removed. A call or indirect call writes
{1, return address, block ctx} at ``cdepth mod 32``, increments ``cdepth`` (6 bits) and
increments ``cvalid`` up to 32. A return decrements ``cdepth`` and decrements ``cvalid`` down to
0. A block-end record advances the bottom by one when its block holds a push, that is when the
block's end type in the FTQ, after any truncation, is a call or an indirect call. The bottom
follows the pushes and not the retired call instructions, because a block can push for a call
that turns out to be a jump to the same target, and no redirect removes that push.

The retire updates of a cycle are applied first. A repair, an s2 update and the end-of-cycle
clear of ``top_valid`` all test liveness with the bottom after them and the allocation pointer
after the cycle's own push. The return address of a retired
call is ``window*16 + slot + (rvc ? 1 : 2)`` with the window of the block's start PC.

A thread's queue must never hold more than 32 live entries, so T can take a prediction slot only
when ``(alloc - bottom) mod 64`` plus T's valid blocks in s1 and s2 is at most 30 at the start of
the cycle. The block and a repair at one of its slots then add at most one more push.

The first cycle of every clean walk makes both threads' queue and stack entries invalid and sets
``cvalid`` to 0. Pointers and depths are kept. A clean walk runs with the FTQ empty, so the queue
holds no live entry then. The flop clear of a selective walk of T makes every queue and stack
entry of T whose context matches the selection invalid, and keeps ``cvalid``, pointers and
depths.

Two-cycle write slots
---------------------

An update entry whose block allocates in TAGE or ITTAGE needs a two-cycle write slot. When its
thread W wins a write slot in cycle c with such an entry at the head of its queue, the grant of c
has ``write_first`` set, and the tables are read at the recorded indices and nothing is written.
Cycle c+1 is granted to W again as the second cycle without arbitration, nobody predicts, and
every write of the entry is done then. Both cycles are charged to W, only c can be a contested
cycle, and the entry leaves the queue at the end of c+1. An entry without an allocation takes a
one-cycle write slot as before. ``write_stolen`` counts every cycle of a write slot.

In partitioned mode the second cycle is W's next own cycle c+2, and c+1 belongs to the other
thread, whose own accesses change the RAM outputs. ``chj_train`` therefore keeps the TAGE and
ITTAGE data read for W in a register of W, loaded at the end of c+1, and forms the writes of c+2
from it. The entry leaves the queue at the end of c+2, and both cycles count ``write_stolen``.

A walk step of a selective walk is granted like a two-cycle write slot and uses the same second
cycle (c+1, or c+2 in partitioned mode). It counts no ``write_stolen``.

FTQ
---

The FTQ has 64 entries. In single-thread mode thread 0 has base 0 and size 64. In shared and
partitioned mode thread 0 has base 0 and thread 1 base 32, size 32 each. A block's entry index is
base + (FSN mod size), so no lookup is needed.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Array
     - Organisation
     - Reader
   * - Request fields
     - One ``chj_ram_1r1w`` of 64 x ``ftq_req_t`` (89 bits)
     - Instruction cache issue
   * - Checkpoints
     - Two ``chj_ram_1r1w`` of 32 x ``ckpt_t`` (318 bits), one per FTQ half
     - Redirect of each thread
   * - Metadata
     - Four ``chj_ram_1r1w`` of 16 x ``meta_t`` (410 bits), by FTQ half and FSN bit 0
     - Two retire lanes
   * - Truncated ends
     - Two ``chj_ram_1r1w`` of 32 x ``ftq_trunc_t`` (43 bits: end rvc, end type, taken and
       next PC of the redirect), one per FTQ half
     - Instruction cache issue
   * - Per-entry flops
     - Start slot, end slot (the redirect slot after a truncation), redirected flag, push flag
       (end type call or indirect call after any truncation), the block's context, a stale
       bit (specified, for snoops) and the clear mark of the histories
     - Range checks, retire, issue

s2 writes the request, checkpoint and metadata arrays once per cycle. The checkpoints are banked
by FTQ half so that both threads' redirects can read in one cycle, and the metadata by half and
FSN bit 0 so that the two retire lanes can read two consecutive blocks. In single-thread mode the
half is FSN bit 5.

In every mode the checkpoint row of a block is the low five bits of its FSN and the metadata row
is bits 4 to 1. Each checkpoint and metadata RAM takes its write row from its own copy of those
bits of both threads' tails, which is loaded from the next tail together with the tail registers
and selected by the s2 thread. No net then carries the row to more than the nine macros of one
RAM, and the copies are kept apart in synthesis. The half, the metadata bank and the request
array's index come from the tail registers.

A mispredict truncates its block one cycle after it is accepted, from a registered copy of the
redirect, and so writes the truncated-end array of the block's half. Both threads can truncate in
one cycle, but in shared and partitioned mode each thread owns one half, and thread 1 never
truncates in single-thread mode, so each array takes at most one write per cycle. The s2 write
leaves the truncated end alone, because the redirected flag, which it clears, selects between the
stored and the truncated end. The array of the chosen block's half is read at the cache-slot
choice, from the same index as the request array, and the block is presented in the next cycle.
A truncation written in the choice cycle was accepted in the cycle before, so the presented block
must carry it. It is forwarded from a register, because the array returns the old row.

The other per-entry fields stay in flops. The range checks read the start and end slots, and the
snoop checks the context, in the cycle in which the redirect's or the load's FSN arrives, so an
array read would come one cycle too late. The end slot, the redirected flag and the push flag are
also read by both retire lanes and the presented block in one cycle, and a selective walk sets
the stale bits, and a history clear the clear marks, of every entry of its thread in one cycle.
The clear mark of a mispredicted block is read in the repair cycle c+1 at the entry of the
registered copy that truncates the block. A start and an execute context change are taken from
the repair registers and one registered context-change bit, so the clear adds no logic to the range
checks. By then the marks also hold a clear presented in c.

The metadata is 410 bits per block. It holds only what training decides on or writes, and the
allocation reads of TAGE and ITTAGE are done at training time so that no useful-bit vectors need
to be stored. The checkpoint is 318 bits, because ITTAGE indexes from the 64-bit path history
directly and needs no folds. Together with the request and truncated-end arrays the FTQ holds
about 55 Kbit in arrays.

``chj_ftq`` holds the redirect and checkpoint logic and the snoop checks, and places four
modules: ``chj_ftq_ptrs`` (one per thread: head, issue, tail, range checks and the pending
replay), ``chj_ftq_entries`` (the per-entry flops, the truncated-end arrays and the truncation that
waits one cycle for them), ``chj_ftq_issue`` (the request array and the fetch output stages) and
``chj_ftq_retire`` (the metadata arrays and the training records).


Issue to the instruction cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fetch port has one output stage. A thread T is cache-ready in cycle c when ``issue != tail``
at the start of c and ``stall_r[T]`` is 0 at the start of c, that is its stall hint was low in
c-1. In cycle c, when the stage is empty or being transferred, the cache-slot arbiter may choose
a cache-ready thread. In single-thread mode only thread 0 can be chosen. In shared mode a cycle in which the stage is free and both threads are
cache-ready is contested. It goes to the thread that did not win the previous contest, and the
first contest goes to thread 0. Only contested cycles change the turn. The chosen block is
presented from c+1 until transferred, and ``issue[T]`` advances at the end of c.

Partitioned mode
  Each thread has its own output stage, and the port shows thread 0's stage in even cycles and
  thread 1's stage in odd cycles, so a request of T is transferred only in an own cycle of T. In
  cycle c the arbiter may choose a block of the thread that does not own c, when that thread's
  stage is empty at the start of c and it is cache-ready. The block is presented from c+1, an own
  cycle, and in every later own cycle until transferred. A block written into the FTQ in cycle x
  can therefore still be presented in x+2. Every other rule of this section holds per thread, with
  "presented" meaning held in the thread's stage. In the other modes only the stage of thread 0
  is used, for both threads.

The choice ignores the redirects of cycle c. If a redirect accepted in c squashes the chosen block,
or a replay rewinds past it, the choice is cancelled, nothing is presented, and the redirect's
pointer update wins. The turn changes anyway. A block that a mispredict of the same cycle
truncates is presented with the end it had at the start of the cycle, as the interface document
states, because the request is read in the cycle of the choice.

The presented request carries the thread, FSN, start PC, ``req_length(start slot, pred)``, taken,
end slot, end type and next PC, using the truncated end when the block was truncated. The first
block after a replay starts at the replay slot.

If a redirect accepted in cycle c squashes the presented block (a mispredict at (f, k) with the
presented FSN after f, a replay at (f, k) with the presented FSN at or after f, or a start of that
thread), the stage is emptied at the end of c. ``o_fetch_valid`` is 0 in c+1 unless a block was
chosen in c, and that block cannot be of the same thread.

Redirects
~~~~~~~~~

A mispredict redirect (predecode, or execute of kind mispredict) at (T, f, k) is accepted when f is
in flight and the block's start slot is at most k and k is at most its end slot (after any earlier
truncation). Otherwise it is dropped with ``redirect_range`` and the ``errors`` event. When
accepted, tail becomes f+1, issue becomes the earlier of issue and f+1 in FSN order from head,
and block f is truncated. Its end slot becomes k, and its end rvc, end type, taken and next PC
become the redirect's. The block is marked redirected with redirect slot k. T predicts again from
the new PC with FSN f+1.

A replay redirect at (T, f, k) has the same range check. When accepted, issue becomes the earlier
of issue and f in FSN order from head, so a replay of a block that has not been sent again yet
leaves issue alone. Tail, the younger blocks, ``pc_r``, the histories, the return stack, the
pipeline and the POT stay as they are, and T does not recover. The stored blocks f, f+1 and later
are sent again, f from slot k. The correspondence unit discards the thread's chains and PBT results
whose O is at or after (f, k).

Pending replay
  Each thread holds at most one pending replay position (f, k'). An accepted replay at (f, k)
  sets it to (f, k) when none is pending or the pending one is younger than (f, k). A replay at or
  after the pending position leaves it as it is, because the core discarded everything from the
  older position. Issue then moves exactly as above, which leaves it where it is. The pending
  replay ends when block f is chosen for the cache slot and the choice is not cancelled (the
  presented request then starts at k'), when f is freed by retire, at a start redirect of T, and
  as given below for a mispredict. Because it is set only by a replay that moves issue to f or
  finds issue at or before f, the pending block is never before issue. A replay at (f, j) in the
  cycle in which the arbiter chooses the pending block f cancels that choice, also when j is at
  or after k' and the pending replay stays, so f is chosen again later and sent from k'.

Mispredict and a pending replay
  A mispredict at (f, k) of T meets T's pending replay (g, k'), as it stands at the start of the
  cycle, in one of four ways:

  * g after f: the replay is cancelled with the squashed blocks.
  * g before f, or g = f with k' at or below k: the replay stays, and f is then sent from k' to
    its truncated end k.
  * g = f with k' above k and issue at f: the replay is cancelled and f is not sent again,
    because the core holds f from its start slot up to k' and every slot after k is off the path.
    Issue becomes f+1 at the end of the cycle. If the cache-slot arbiter chooses f in the same
    cycle, the choice is cancelled, nothing is presented in the next cycle and the turn changes
    anyway.
  * g = f with k' above k and issue before f: the replay becomes a skip of f. In the first cycle
    that starts with issue at f, T is not cache-ready and issue steps to f+1 at the end of that
    cycle, and the skip ends there. A redirect or retire of that cycle that moves issue wins
    over the step, while one that leaves issue where it is (a mispredict at a block after f, for
    example) does not stop it. Until then the skip ends as a pending replay does, and a later
    replay at (f, j), which the range check holds to j at or below k, is older and replaces it.

  A block f that is already presented when the mispredict is accepted (chosen in an earlier
  cycle, from k' when it was a replay) keeps its payload until it is transferred, as the
  interface document states for every presented block. The core drops it, because all of it lies
  after k.

  When a predecode mispredict and an execute replay of T meet in one cycle, only the winner acts,
  so a mispredict at (f, 2) beats a replay at (f, 5) and cancels a pending replay at (f, 6), while
  a replay at (f, 2) beats a mispredict at (f, 5) and the mispredict has no effect.

Two redirects of one thread in one cycle are resolved as the interface document states. Redirects
of different threads in one cycle are both applied.

Retire
~~~~~~

The two lanes are handled in order. A record of thread T is accepted when its FSN equals
``head[T]`` (after lane 0 when both lanes are of T) and its slot is above the slot of the previous
accepted record of the same block (the first record of a block is always in order). An FSN that is
not in flight gives ``retire_range``, and an in-flight FSN that is not the head, or a slot that does
not increase, gives ``retire_order``. Both are dropped and counted in ``errors``. A block-end record
frees its entry, and head advances at the end of the cycle. The interface allows a block-end record
only once the block has nothing more to send and its request was transferred, which
``a_retire_after_fetch`` checks. Should a core retire a block that it was never sent, issue still
advances with head, so head never passes issue. Retire records are applied before the redirects of
the same cycle.

For each accepted record, the metadata is read and handed to ``chj_train`` in c+1 as
``train_rec_t``, with the start slot, redirected flag and redirect slot from the flops. A
block-end record also carries the push flag as ``ras_push`` for the return stacks.

Other FTQ rules
~~~~~~~~~~~~~~~

Thread 1 redirects and retire records in single-thread mode are dropped and counted in
``inputs_dropped`` of thread 1. The FTQ is empty when head equals tail for both threads. The
``ftq_full`` event counts the cycles in which a thread meets every condition of ``pred_ok`` but the
share rule, whatever the hold rule of the arbiter says. Each accepted redirect counts one of
``redir_predecode``, ``redir_execute`` (execute mispredict), ``redir_replay`` and ``redir_start``.

Training
--------

Metadata
~~~~~~~~

s2 records for each block: the thread's walk epoch as it is in the s2 cycle, the context, the start PC, the four BTB way
summaries from s1, the bimodal index and row as read, and the first two conditional hits at or
after the start slot in order, with their valid flags, slots and predicted directions. These are
the hits used by the s2 walk, including ones past the block's end, and each direction is the
final TAGE direction of its slot even past the end. It also records the TAGE indices, tags and
provider fields, the ITTAGE indices, tags and provider fields, the pre-computation use with the
ITTAGE agreement, and the indirect-miss cause with its end slot (``meta_t``).

Records and accumulation
~~~~~~~~~~~~~~~~~~~~~~~~

``chj_train`` runs each record through a ``chj_train_lane``, lane 1 on the state that lane 0
leaves, and keeps the accumulators, the allocation filters and the victim counters.
``chj_train_queue`` holds the update queues, and ``chj_train_write`` turns the head entry into
the RAM reads and writes of a write slot.

``chj_train`` handles the records in c+1, lane 0 first. A record whose metadata epoch differs from
the thread's epoch in c+1 is dropped and has no effect. A start redirect of T accepted
in cycle c clears T's accumulator in c+1, after the records of cycle c are processed, because the
squashed head block will never send its block end.

Each thread has an accumulator for the block being retired: the bimodal row, the BTB way writes
and the set of retired branch slots. On the block-end record it becomes one update entry and is
pushed into the thread's update queue of 4 entries if it writes anything. If the queue is full
the entry is dropped, with ``update_drop`` and ``updates_dropped``. A pop by a write slot in the
same cycle does not count as room. Both lanes can push in one cycle, and lane 1 sees the queue
after lane 0's push.

BTB rules for a retired record at slot s of type t other than none:

* The hit way w is the lowest way whose summary shows a hit at slot s.
* With a hit, way w is written with the entry built from the record (valid, tag and set from the
  start PC, block context, slot s, rvc, type, target) when the type or rvc differs from the
  summary, or when the record is taken and the block was redirected at s.
* Without a hit, a taken record allocates unless the thread's allocation filter holds the branch
  (PC ``window*16 + s`` and context). The filter is a 4-entry FIFO per thread of the last
  allocations, each {PC, context, set, way}. The victim is the lowest way whose summary is not
  valid, that this block's update does not already write, and that no filter entry of either
  thread names together with this set. Without such a way it is the way of a 2-bit round-robin
  counter, which advances after each use, whatever the filters name. The other modes use one
  global counter, and partitioned mode uses one counter per thread (``victim[T]``). Reset and the
  first cycle of every clean walk clear all three. The allocation is pushed into the filter with
  its set and way, and nothing else enters it.
* The summary was read when the block was predicted, so two blocks in flight that allocate in one
  set see the same empty ways. The set and way in the filter keep the later block off the way
  that the earlier one took. In partitioned mode a set of one thread never equals a set of the
  other, because the set holds the thread, so only the thread's own filter can name it.
  Lane 1 sees both filters as lane 0 leaves them, also when the two lanes belong to different
  threads.
* At the block end, every way whose summary shows a hit at a slot between the start slot and the
  block-end record's slot, with no retired record of a type other than none at that slot in this
  block, is invalidated (written all zero). A way that this block's update already writes is left
  to that write.

An update entry is {``btb_wr_t`` (set, way mask, four entries), ``bim_wr_t``}. The head entry of
T's queue is written in a write slot of T, and a write in cycle c is visible in c+1. The first
cycle of a clean walk clears both threads' queues, accumulators and filters. A selective walk of
T requested in cycle a clears T's queue, accumulator and filter at the end of a+2, and records of
T in their training stage from a+1 until the walk ends train nothing.

Events per record that trains: ``retired_cond`` for a conditional, ``retired_ind`` for a jalr or
indirect call, ``retired_ret`` for a return. A retired branch at slot s of a block redirected at s also
counts ``cond_mispredict``, ``ind_mispredict`` or ``ret_mispredict`` by the same grouping, and a
record that counts ``ind_mispredict`` also counts one indirect-miss cause (see the correspondence
unit).
``write_stolen`` counts each write slot. Training is idle when no queue entry, no accumulator in
progress and no record in its stage remain.

The TAGE and ITTAGE rules are given in their sections, and the committed return stack in the
return-stack section. PBT confidence and load-to-jalr learning are specified with the
correspondence unit and the dependence predictor.

Dependence predictor
--------------------

The dependence predictor learns two kinds of link from the snooped loads and the retired
indirect jumps. Every table entry carries the full context, and a snoop's context is the context
stored with its block in the FTQ.

The predictor is ``chj_dep_pred`` with three submodules: ``chj_dep_window`` (the P0 and P1
snoop registers, the snoop drops, the producer windows and their lookups), ``chj_dep_learn`` (the
learning requests, the filter, the learning queues and the push, drop and filter counts) and
``chj_dep_table`` (the dependence table, its launch reads, the shared port with its arbitration,
and the learning update). Their shared types are in ``chj_dep_pkg``.

PCs are hashed to 10 bits::

  H(pc) = pc[9:0] ^ pc[19:10] ^ pc[29:20] ^ {2'b0, pc[37:30]}

Snoop pipeline
~~~~~~~~~~~~~~

A snoop seen in cycle c passes three stages, P0 in c, P1 in c+1 and P2 in c+2. In every
stage it is checked against the redirects accepted in that cycle. When a redirect drops it, it has
no effect from that stage on, and what earlier stages did stays done.

=====  ==================================================================================================
Stage  Work
=====  ==================================================================================================
P0     The FTQ checks the snoop against the pointers at the start of c and reads the context of its
       block from the per-entry flops. The base ``addr - sext(imm)`` and ``H(pc)`` are computed.
P1     Producer window lookup and insert, load-to-load learning request, launch read of the
       dependence table, stride subtraction
P2     Learning filter and push of the P1 request, stride table update and chain launch (see the
       pre-computation engine)
=====  ==================================================================================================

A snoop of thread 1 in single-thread mode is dropped in P0 and counted in ``inputs_dropped`` only,
whatever its FSN. Any other snoop whose FSN is not in flight at the start of c is dropped and
counted in ``snoops_dropped``. A snoop in flight whose size is not 3 (doubleword) goes no further
than P0 and counts nothing. A snoop of a thread T with a selective walk pending or running is
dropped in every stage and counts nothing, and so is a snoop whose block has its stale bit set in
the FTQ. The stale bit of every entry of T's FTQ range is set at the end of cycle a+2 of a selective
walk of T requested in a, also for a block written in a+2, and a later s2 write of the entry clears
it, so a load of a block predicted before the walk never trains or launches after it.

A redirect of thread T accepted in cycle x drops T's snoops in P0, P1 and P2 of cycle x as
follows. The slot of a snoop is ``pc[3:0]``.

===========================  ========================================================================
Redirect                     Snoops of T dropped
===========================  ========================================================================
Start, or context change     Every one
Mispredict at (f, k)         Those whose block is in flight at the start of x and that are younger
                             than (f, k)
Replay at (f, k)             Those whose block is in flight at the start of x and that are at or
                             after (f, k)
===========================  ========================================================================

A dropped snoop counts nothing. These are the same rules by which chains are aborted, so a
snoop that reaches the end of P2 launches only chains that no redirect has yet aborted.

Producer windows
~~~~~~~~~~~~~~~~

Each thread keeps its last 16 snooped doubleword loads as {valid, ctx, ``H(pc)``, value,
saturated links}, the oldest replaced. A doubleword snoop is inserted at the end of its P1. Lane 0
is inserted before lane 1, and a load is inserted after its own lookup, so lane 1 sees lane 0 of
the same cycle but a load never sees itself.

The saturated links of an entry come from the load's own launch read, whose address cycle is
its P1 (so it shows the table at the start of P1) and whose data cycle is its P2. For each way w
of that read the entry holds a flag and the way's {kind, consumer hash, offset}. The flag is set
when way w holds a valid link of the load's context and producer tag with conf 3. The flags are
written into the entry at the end of the load's P2, and a lookup in the load's P2 that selects
the entry takes them from the launch data of that cycle, so every lookup after the insert sees
the flags of the launch read. Only lane 1's lookup in the load's own P1 comes before the data,
and a request that it gives is filtered in the next cycle with that data (see the learning
queues). The flags are not changed after that, so they show the table as the launch read saw
it. An entry inserted at the end of P1 keeps its flags whatever happens to its snoop in P2.

Load-to-load link
  In P1 a doubleword snoop at an 8-byte aligned address looks up its base among the window
  values of its thread with its own context. The newest match gives a learning request from that
  producer to the load, with offset ``imm``.

Load-to-jalr link
  A retire record of type jalr or indirect call that trains (see training) looks up its target
  as a 64-bit byte address, ``{{25{t[37]}}, t, 1'b0}``, among the window values of its thread
  with the block's context, in the training stage of the record (c+1 for a record accepted in
  c). The newest match gives a learning request from that producer to the jump, with offset 0,
  which is taken in c+2. The jump's PC is ``window*16 + slot`` with the window of the block's
  start PC.

Both lookups see the window as it is at the start of their cycle, with the lane 0 insert
forwarded to lane 1 in P1.

Dependence table
~~~~~~~~~~~~~~~~

The table has 64 sets of 4 ways, set ``H(producer)[5:0]`` (``{tid, H[4:0]}`` in partitioned
mode). A link is {valid, kind, ctx, producer tag ``H[9:5]``, consumer hash ``H(consumer)``, offset
12 bits, conf 2 bits} (37 bits). The tag holds bit 5 in every mode, so set and tag together hold
the whole producer hash also when the partitioned set gives bit 5 up. A link is confident when
conf is 2 or more.

The rules below define the table's content in every cycle, the *table at the start of cycle c*.
Learning changes it as if its read and write were made in one cycle, and the clears of a cycle
take effect at its end (see abort). Every read returns a set as it is in the table at the start
of the read's *address cycle*, and its user acts on it in the *data cycle* that follows. A set is
read by three ports:

Launch reads
  Each snoop lane has its own launch read. Its address cycle is P1, and the address is formed
  from the P1 registers of the snoop (its hash, thread and the mode of P1). Its data cycle is P2,
  where the launch uses the links. So a launch sees the table at the start of its snoop's P1, as
  before this rule.

Shared port
  The third port is shared by chain read-ahead and learning. It is given in the *grant cycle* g,
  which is its address cycle, from state at the start of g only: the learning queues, the
  selective-walk state of each thread, the chain table and, in partitioned mode, the owner of g.
  Nothing that arrives in g (a redirect, a response, a snoop, a retire record) changes the grant
  of g. The data cycle is g+1.

A thread is urgent in a cycle when its learning queue holds 4 or more requests at the start of
the cycle and no selective walk of the thread is pending or running. In a grant cycle in which a
thread is urgent, the port goes to learning and no chain reads. Otherwise it goes to the
lowest-index chain that needs a link read at the start of g, and only when no chain needs one, to
learning. In partitioned mode only the urgency of g's owner counts and only g's owner can be
given the port (see partitioned mode). A chain that needs a link read and does not get the port
waits for it, as every chain but the lowest does when chains alone want the port.

A chain given the port in g stops needing a link read at the end of g, so it is not a candidate
in g+1, and the port can go to another chain or to learning in g+1. It reads the set of the
consumer hash it wants, as the set is at the start of g, and decides at the end of g+1 (link
choice in the chains section, and the response rows). From g+2 its state shows the decision. A
chain that is freed or aborted in g or in g+1 ignores the data. A chain therefore acts on a link
read one cycle later than a read made and used in one cycle would allow.

A learning request given the port in g leaves its queue at the end of g, and the thread's turn
(last learning cycle) is set at the end of g. Its read and write count as made in g: it sees the
table at the start of g, and its update is part of the table at the start of g+1, exactly as when
reading and writing in one cycle. The clears of g combine with it as before: the clean-walk clear
of g leaves every way invalid, so a request given the port in the first cycle of a clean walk
leaves no link behind, and a flop clear of g removes the selected links of the table at the start
of g except a way that the request of g allocates.

A learning write is therefore visible to every launch read whose address cycle is after the grant
cycle of the write, to every chain given the port after it, and to the next learning request.

Implementation
  The links without their valid bits and contexts sit in ``chj_ram_1r1w`` arrays of 64 rows by
  120 bits (4 ways of {kind, producer tag, consumer hash, offset, conf}, 30 bits), one copy per
  read port: launch lane 0, launch lane 1 and the shared port. Every copy is written whole by the
  one write port. The valid bits (64 x 4) and the contexts (64 x 4 x 6) stay in flops, because
  the clean walk clears every valid bit and a flop clear tests every context in one cycle. The
  arrays and the flops hold the table one cycle late: a learning request given the port in g reads its set in
  g, computes the new set in g+1 from the data and writes it at the end of g+1, and the clean-walk
  and flop clears of cycle c are applied to the valid flops at the end of c+1 (registered, with
  the selection), combined with the learning write of c+1 as the rules combine them in c. So the
  arrays and the valid flops at the start of c+1 hold the table at the start of c. The data of a
  read addressed in c is taken in c+1 from its array, except that a write made at the end of c to
  the same set is forwarded, and the valid bits and contexts are taken from the flops in c+1. The learning
  read of g+1 forwards in this way the write in flight of the request given the port in g. No
  read address depends on an input of its address cycle: the launch address comes from the P1
  registers and the shared-port address from the chain table and the learning queues.

Each thread has a learning queue of 8 entries {kind, ctx, producer hash, consumer hash, offset}
in flops. A learning request is registered with its producer's flags at the end of the cycle of
its lookup and is taken in the next cycle, so a load-to-load request is taken in P2 of its load
and a load-to-jalr request in c+2 for a record accepted in c. In one cycle the requests are taken
in this order: lane 0, lane 1, training lane 0, training lane 1. Each request is then handled by
the first of these rules that applies:

#. A request is filtered when the window entry of its producer (the newest match that gave the
   request) has a saturated link with the request's kind, consumer hash and offset. The flags
   are those that the lookup saw. A lane 1 request whose producer is lane 0's load of the same
   cycle takes them from that load's launch data, which arrives in the cycle in which the
   request is taken. A filtered request is not pushed and counts ``learn_filtered``.
#. A request that finds its thread's queue full, after the pushes of the earlier requests of
   this cycle, is dropped and counts ``learn_dropped``. A pop in the same cycle does not make
   room.
#. Otherwise the request is pushed behind the earlier ones.

Both events are counted on the request's thread in the cycle in which the request is taken. A
request of a thread that has a selective walk pending or running in that cycle is not taken and
counts nothing, and neither is a request whose lookup was made in the first cycle of a clean
walk. What happens to the load or the record in the taking cycle does not change its request,
as with the window insert.

The window entry has the request's context and producer hash, so a filtered request would only
have raised a link at conf 3. The flags are a snapshot, so a request is filtered also when its
link has lost confidence or its way has been replaced since the producer's launch read. When the
port goes to learning and both queues hold a request, the thread that did not have the last
learning cycle goes first (thread 0 after reset). A learning request given the port in g updates
its set as the set is at the start of g, as follows, and the result is in the table at the start
of g+1:

* A matching link (same kind, context, producer tag, consumer hash and offset) gets conf + 1,
  saturating at 3.
* Otherwise the lowest invalid way, or else the lowest way with conf 0, takes the new link with
  conf 1.
* If there is none, every way's conf is decremented.

Learning runs whatever ``CTRL.pce_en`` says, so that the table is trained when the engine is
switched on.

Pre-computation engine
----------------------

Nothing the engine does is visible to the program. ``CTRL.pce_en`` gates launches and the use of
results. A chain already running when ``pce_en`` is cleared runs to its end.

The engine is ``chj_pce`` (chain table, aborts, responses, completion and the shared read port)
with three submodules: ``chj_pce_launch`` (launch candidates and their entries),
``chj_pce_port`` (address generators, request queues and the port) and ``chj_pce_stride``
(stride table and the launch stage registers). Their shared types are in ``chj_pce_pkg``.

Chains
~~~~~~

The chain table has 8 entries. An entry holds the thread, O's context, O's PC, FSN and
``H(O.pc)``, the ASID that O's context ID maps to at launch, the lookahead flag, a 64-bit value, the number of loads
issued, the consumer hash to read next, and the chosen next link. The request tag of a chain is
its index with a top bit of 0, and a chain has at most one load outstanding. The ASID at launch
is the one that O ran in, because a context-ID reuse requests a walk of T that drops T's snoops
and aborts T's chains from the next cycle, except where nothing of T is in flight (ASID map).

Link choice
  A chain chooses among the links of a consumer hash x that are valid, of its context, with
  producer tag ``x[9:5]`` in the set of x and confident. A lookahead chain ignores links whose
  consumer hash equals ``H(O.pc)``. It takes the lowest way with a load-to-jalr link, or else the
  lowest way with a load-to-load link, or else none. A chain that is not lookahead and chooses a
  link whose consumer hash equals ``H(O.pc)`` (a list's next pointer) has moved one instance
  ahead, so it becomes a lookahead chain at the end of that cycle. For a link read on the shared
  port that cycle is the data cycle, one after the grant (see the dependence table).

This one rule serves the launch, the lookahead step and every read-ahead. It replaces "O's lowest
confident link" for the lookahead step, so that a load-to-jalr link is preferred in every step.

Launch
~~~~~~

In P2 (the launch cycle L) each surviving doubleword snoop O of thread T has a list of
candidates, in this order:

#. its confident links from the P1 launch read, in way order,
#. its lookahead chain, when the stride rule below asks for one.

Only the first two candidates of each lane are launched. With ``pce_en`` clear nothing is
launched and the stride table is not updated. Candidates take the lowest free chain entries in
the order lane 0 first, lane 1 second, each in list order, so at most four chains start in one
cycle. An entry is free when it is free at the start of L. Every candidate past the second of
its lane, and every candidate left without a free entry, is dropped and counted in
``launch_dropped``. A launched chain counts ``chain_launched`` at L.

==========================  ==================================================================
Candidate                   The chain at the end of L
==========================  ==================================================================
Load-to-jalr link           Waits to complete with O's value as the target (no load)
Load-to-load link           Wants its first load at ``O.value + sext(offset)`` and a link read
                            for the link's consumer hash, so it can be given the shared port from
                            L+1 and decide at the end of L+2 at the earliest. It is lookahead
                            when that hash equals ``H(O.pc)``
Lookahead                   Wants its first load at ``O.addr + sext(stride)`` and holds O's
                            chosen link (link choice above, as a lookahead chain) as its next link
==========================  ==================================================================

The request privilege and ASID are O's privilege and the ASID map entry of O's context ID at the
start of L. A request carries a doubleword address, so a lookahead address that is not 8-byte
aligned (an O at an unaligned address) loads the doubleword that holds it.

Stride table
~~~~~~~~~~~~

A 32-entry table indexed by ``H(O.pc)[4:0]`` (``{tid, H[3:0]}`` in partitioned mode) with tag
``H[9:4]`` (6 bits, also in the modes whose index holds bit 4) and context holds {address,
stride (16 bits signed), conf (2 bits)}. Every launching snoop with at least one confident link
updates it in P2, lane 0 before lane 1, and each update sees every earlier one:

* A missing entry is allocated with the address, stride 0 and conf 0.
* Otherwise let d be the address minus the stored address. If d fits in 16 signed bits and
  equals the stored stride, conf increments (saturating at 3). If it fits and differs, it is
  stored and conf is cleared. If it does not fit, the stride is stored as 0 and conf is cleared.
* The address is stored in every case.

When ``CTRL.lookahead_en`` is set, conf is 2 or more after the update and the lookahead link
choice finds a link, a lookahead candidate is added. Its load address uses the stride after the
update.

Address generators
~~~~~~~~~~~~~~~~~~

Two address generators form the load addresses. In every cycle they go to the candidates below
in this order, and a candidate is granted only when a generator is left and its thread's request
queue has a free entry after the pushes already granted in this cycle (a pop of the same cycle
does not count):

#. the response handled in this cycle, when its chain's next link was known at the start of the
   cycle and is a load-to-load link and the chain has issued fewer than 4 loads. A link read
   whose data cycle is this cycle does not make the link known at the start of it,
#. the chains that want a load, in index order.

A granted address is pushed into the thread's request queue at the end of the cycle, in grant
order. A chain that was not granted keeps its value and tries again in the next cycle. A chain
granted a load-to-load step wants a link read for that link's consumer hash from the next cycle,
so the read can be granted in that cycle at the earliest and decides one cycle later.

Request queues and the port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each thread has a request queue of 2 entries {tag, thread, privilege, ASID, address}. In every
cycle the port presents the oldest queue entry of both threads, by push cycle with ties to thread
0. A transfer pops it at the end of the cycle, and the chain's load is outstanding from the next
cycle. When a chain is aborted, its queued request leaves the queue at the end of the abort cycle,
so it is presented in that cycle for the last time. A request transferred in the cycle of its
chain's abort counts as sent. In partitioned mode the port presents the oldest entry of thread
0's queue in even cycles and of thread 1's queue in odd cycles, and only that entry can be
transferred.

Responses
~~~~~~~~~

At most one response arrives per cycle. A response in cycle r is handled in r+1. Its tag is
outstanding when its chain's request was transferred in a cycle before r and no response with
that tag arrived in between. A response whose tag is not outstanding is dropped, sets
``ERR.pcl_tag`` and counts ``pcl_rsp_dropped`` in r+1 on thread 0, or in partitioned mode on the
thread that tag bit 2 names, and does not count ``errors``. Otherwise, in r+1:

============================  ===============================================================================
Chain and response            Outcome in r+1
============================  ===============================================================================
Chain aborted                 The entry is freed and the data discarded. Nothing is counted
No translation                The chain ends without a result and counts ``chain_no_trans``, or
                              ``chain_aborted`` alone when a redirect of r+1 aborts it
Next link not read yet        The chain keeps V and waits for its link read. The read whose data cycle is y
                              (granted in y-1, possibly in r) decides at the end of y as in the rows below,
                              and the chain acts from y+1
No next link                  The chain ends without a result
Load-to-jalr link             The chain completes with target V in r+1 (completion port)
Load-to-load link, 4 loads    The chain ends without a result
Load-to-load link, fewer      The next address ``V + sext(offset)`` is formed in r+1 if an address generator
                              is granted, and otherwise the chain keeps V and waits for one
============================  ===============================================================================

A chain that ends without a result frees its entry at the end of that cycle and counts nothing.
The first request of a chain launched in L is presented at the earliest in L+2, and the request
after a response in r at the earliest in r+2.

Completion
~~~~~~~~~~

One chain completes per cycle. The response handled in the cycle goes first, or else the
lowest-index chain that waits to complete. The completion in cycle y, of a chain that no redirect
of y aborts, does this at the end of y:

* A target V is valid only when ``V[63:38]`` are all equal. Otherwise the chain ends without a
  result.
* The PBT entry ``H(jalr)[4:0]`` of the chain's load-to-jalr link, when it is invalid or holds
  another tag ``H[9:4]`` or context, is reset to {valid, tag, ctx, conf 0, both results
  invalid}. The result, lookahead for a lookahead chain and simple otherwise, takes {valid,
  ``V[38:1]``, O PC, O FSN}.
* When the POT has no entry for (O PC, ctx), the lowest invalid entry, or else the entry at a
  5-bit round-robin pointer, which then advances by one, is allocated with no instances. In
  partitioned mode the entry is the lowest invalid one of T's half (0 to 15 for thread 0, 16 to
  31 for thread 1), or else {T, ``pot_ptr[T]``} with a 4-bit pointer per thread. Reset and the
  first cycle of every clean walk clear the three pointers.
* The chain counts ``chain_completed`` and frees its entry.

Abort
~~~~~

A redirect of T accepted in cycle x aborts T's chains at the end of x as follows. A chain is
aborted at most once and counts ``chain_aborted`` in x.

===========================  ========================================================================
Redirect                     Chains of T aborted
===========================  ========================================================================
Start, or context change     Every one
Mispredict at (f, k)         Those whose O is in flight at the start of x and younger than (f, k)
Replay at (f, k)             Those whose O is in flight at the start of x and at or after (f, k)
===========================  ========================================================================

The FSN wraparound scrub aborts the same way. A selective walk of T aborts every chain of T in
each cycle from a+1, its request cycle plus one, until it ends (each chain once), and no chain of
T is launched in those cycles. An aborted
chain with a load outstanding keeps its entry and tag until the response and is then freed. Any
other aborted chain is freed at the end of x, and its queued request leaves the queue.

The engine is idle (``pcl_idle`` for the mode-change check) when no chain entry is valid, both
request queues are empty and no snoop is in P1 or P2. The first cycle of a clean walk clears the
windows, the dependence table, the learning queues, the stride table, the POT and the PBT. The
flop clear of a selective walk clears the entries of those tables whose context matches the
selection, and T's learning queue.

Timing structure
~~~~~~~~~~~~~~~~

The late inputs of the engine (redirects, tail FSNs, the mode and the launch records) pass
through few gates before a flop. The position checks of aborts and launches never form an offset
from head. An accepted redirect's FSN f is in flight, so an FSN is in flight and after f exactly
when it lies after f and before the tail. Each check therefore takes the FSN's distance from f on
the low FSN bits and compares it with the distance from f to the tail, which is formed once per
redirect (``fsn_squashed`` in ``chj_bpu_pkg``, which the FTQ, the dependence predictor and the
correspondence unit use as well). The stride table is read through
decoded indices, and every compare that the P2 confidence check needs is made in P1 against each
source of the entry, so P2 only selects flop bits. A launch slot takes the free entry whose rank
among the free entries of its pool equals the slot's rank among the valid slots of that pool. The
address generators take the mode from the engine's copy, so in partitioned mode the candidates of
the other thread are removed ahead of the grant. A candidate is granted when it is among the
first two candidates that fit in their thread's queue, and each of these tests is a flat OR over
the earlier candidates, so no grant waits for the one before it. The response's address adds
only the 12 offset bits behind the pick by response index, because the upper bits of the value
are incremented and decremented beforehand. The presented request is not a copy: the port
registers only the thread whose queue head it presents.
Every target that can complete is checked for a valid address before the completion is chosen.

The engine keeps its own copies of the cycle parity register and of the mode, and assertions
check them against the inputs. The mode copy lags the input by one cycle, which is safe because
the engine is idle from the drain cycle of a mode change until after the first cycle of the new
mode (see modes, quiesce and walks). Only the thread that a dropped response counts on is taken
from the mode input, because a stray response can arrive in that first cycle.

Correspondence
--------------

The correspondence unit matches results to predictions by FSN and relies on non-interleaving of O
and C instances, as in *Improving Virtual Function Call Target Prediction via Dependence-Based
Pre-Computation*, sections 3.2 to 3.4.

POT
  32 entries in flops, fully associative on (O PC, context). An entry holds the FSNs of the eight
  most recent fetched instances of O, newest first, each with a valid bit. The slot of every
  instance is O's own slot, so (FSN, slot) compares reduce to FSN compares. Entries are allocated
  by completions and are never freed except by a walk.

PBT
  32 entries, indexed by ``H(jalr pc)[4:0]`` (``{tid, H[3:0]}`` in partitioned mode), tag
  ``H[9:4]`` (6 bits, in every mode) and context. An entry holds a 2-bit confidence and two
  results, simple and lookahead, each {valid, target, O PC, O FSN}. The tag holds bit 4 so that
  the bit that the partitioned index gives up still tells two jalrs apart. The targets are held
  in two RAM arrays, one per result, and the rest of the entry in flops.

``chj_corr_pot`` holds the POT, ``chj_corr_pbt`` the PBT with its completion and confidence writes
and the s1 read, and ``chj_corr_check`` the s1 to s2 registers, the check, the indirect-miss
cause, the wait rule and its marks. ``chj_corr`` decodes the redirects and the scrub for all
three.

Check in s2
~~~~~~~~~~~

Let B be the block of thread T in s2 in cycle c, with context X, FSN b (``tail[T]``), start slot
s, and a final end type of jalr or indirect call at end slot e, so its jalr is J = ``window*16 +
e``. The check sees the PBT and POT as they are at the start of c, that is after every write of
c-1, and applies B's own POT pushes for O loads before the jalr:

#. The PBT entry ``H(J)[4:0]`` hits when it is valid with tag ``H(J)[9:4]`` and context X.
#. For each valid result R of the entry, let L be the instance list of the POT entry for (R's O
   PC, X). When there is no such entry, R is not usable. When R's O PC lies in B's window at a
   slot from s to e, L is B's FSN followed by the first seven instances of the list.
#. The simple result is usable when ``L[0]`` is valid and equal to its FSN. The lookahead result
   is usable when ``CTRL.lookahead_en`` is set and ``L[1]`` is valid and equal to its FSN. The
   simple result wins when both are usable.
#. A usable result is used when ``CTRL.pce_en`` is set and the entry's conf is at or above
   ``CTRL.conf_threshold``. A used result gives the target of B ahead of ITTAGE and the BTB.

The PBT and POT lookups are prepared in s1 from the BTB's jalr candidate, the first unconditional
hit of the s1 sort, which is the only jalr that can end the block, and s2 corrects them for the writes of the s1 cycle, so
the check adds no bubble to the override path.

When B is written into the FTQ, its metadata records usable, used, lookahead (the winning result
is the lookahead one), the PBT index and the winning result's target, all zero when nothing is
usable, and B counts ``pce_usable`` and ``pce_used`` in c.

POT update
~~~~~~~~~~

When B (any block, any end type) is written into the FTQ in cycle c, every valid POT entry of
context X whose O PC lies in B's window at a slot from s to B's final end slot gets b pushed to
the front at the end of c. Its oldest instance falls off. The check of c+1 sees the push.

A POT allocation in c for an entry that c also pushes or drops leaves the entry as the allocation
wrote it.

Retire training
~~~~~~~~~~~~~~~

In the training stage of a record that trains (c+1 for a record accepted in c), a record of type
jalr or indirect call whose metadata has usable set, and whose PC ``window*16 + slot`` has PBT
index equal to the recorded one, updates the PBT. The entry, when at the start of the cycle it
holds tag ``H(pc)[9:4]`` and the block's context, gets conf + 1 when the retired target equals the
recorded target and conf - 1 otherwise, saturating at 0 and 3. Lane 0 is applied before lane 1.
A record with used set and an equal target counts ``pce_correct``. When a completion resets the
same entry in that cycle, the reset wins.

Wait rule
~~~~~~~~~

B waits when, in its s2 cycle c, it is not squashed by a redirect, it does not carry the no-wait
mark, ``CTRL.wait_limit`` is not 0, ``CTRL.pce_en`` is set, its PBT entry hits with conf at or
above the threshold, no result is used, and the chain table holds, at the start of c, a chain of
T and context X that is not aborted and matches one of these:

* not lookahead, with the simple result's O PC and FSN ``L[0]`` (for the simple result's list L),
* lookahead, with ``lookahead_en`` set and the lookahead result's O PC and FSN ``L[1]`` (for the
  lookahead result's list L).

A result that is not valid offers no match. B waits when at least one chain matches, even when
every matching chain completes, ends or is aborted in c. The thread's wait mask records every
matching chain except those that complete, end or are aborted in c, because those can no longer
end the wait. B is then squashed in c like an override, with these differences:

* T's blocks in s0 and s1 are squashed, and ``pc_r[T]`` takes B's start PC.
* T's history takes B's checkpoint with nothing applied, and the return stack is unchanged.
* B is not written into the FTQ, pushes nothing into the POT, trains no L0 entry and counts
  ``pce_wait`` only.

T waits from c+1. While it waits, ``pred_ok[T]`` is false. The wait ends at the end of the first
cycle y from c+1 on in which one of these holds:

* the mask is empty, which happens only in y = c+1,
* a chain of the mask completes, ends or is aborted in y,
* y = c + ``wait_limit`` (the limit of cycle c),
* a redirect sets ``pc_r[T]`` in y.

T can be granted from y+1, so a chain that completes in y is seen by the block that reaches s2 in
y+3, and a chain that completes in c itself by the block predicted again from c+2.

The no-wait mark is set at the end of c. The next block of T granted a prediction slot carries
it, and the grant clears it, as does a redirect that sets ``pc_r[T]``. A block with the mark never
waits, so the block predicted again does not wait a second time. The other thread keeps its
slots throughout.

A wait ends at its limit when in y only the third condition holds: the mask is not empty, no
chain of the mask completes, ends or is aborted in y, and no redirect sets ``pc_r[T]`` in y. The
wait-limit mark of T is then set at the end of y. Like the no-wait mark, it is carried by the
next block of T granted a prediction slot, and that grant clears it, as does a redirect that
sets ``pc_r[T]``. The mark only selects the indirect-miss cause below.

Indirect-miss causes
~~~~~~~~~~~~~~~~~~~~

When B is written into the FTQ in c with a final end type of jalr or indirect call at end slot e,
its metadata records e and the first cause of this table that applies, decided on the check of c.
The metadata of any other block records no cause.

==============  ========================  =====================================================================
Cause           Event                     Condition in c
==============  ========================  =====================================================================
Wrong           ``ind_miss_wrong``        A result is used
Low confidence  ``ind_miss_low_conf``     A result is usable but not used (conf below the threshold, or
                                          ``pce_en`` clear)
Wait limit      ``ind_miss_wait_limit``   B carries the wait-limit mark
No entry        ``ind_miss_no_entry``     The PBT entry misses
No result       ``ind_miss_no_result``    The entry hits, its simple result is not valid, and its lookahead
                                          result is not valid or ``lookahead_en`` is clear
FSN             ``ind_miss_fsn``          Any other case: a result that the check considers is valid, but the
                                          POT has no entry for its O or the instance at its place differs
==============  ========================  =====================================================================

A retire record that counts ``ind_mispredict`` counts exactly one of the events 32 to 39 in the
same training cycle, on the record's thread:

#. ``ind_miss_jump`` when the record's type is jalr,
#. otherwise (an indirect call) ``ind_miss_unpredicted`` when the block's metadata records no
   cause, or an end slot other than the record's slot,
#. otherwise the event of the recorded cause.

Squashes and wraparound
~~~~~~~~~~~~~~~~~~~~~~~

A redirect of T accepted in cycle x changes the correspondence state at the end of x, on the state
at the start of x:

===========================  ==========================================================================================
Redirect                     Effect
===========================  ==========================================================================================
Mispredict at (f, k)         T's PBT results whose O is in flight at the start of x and younger than (f, k) are
                             invalidated, and the same instances leave T's POT lists, the younger ones moving up
Replay at (f, k)             T's PBT results whose O is in flight and at or after (f, k) are invalidated. The POT keeps
                             its instances, because the blocks stay in the FTQ and are not predicted again
Start                        T's PBT results and POT instances whose FSN is in flight at the start of x are dropped
===========================  ==========================================================================================

T's results and instances are those of entries whose context has thread T. A completion in x
writes after these invalidations. Results and instances of blocks retired before x are never
touched by a redirect.

In every cycle c that starts with ``tail[T][13:0]`` = 0x3FFF, T's next block is the last of a
quarter of the FSN range. At the end of c every POT instance and PBT result of T whose FSN has bits
15:14 equal to ``(tail[T]+1)[15:14]`` is invalidated, and every chain of T with such an O FSN is
aborted. No block of that quarter is in flight, because the tail lies at most 64 blocks past the
head, so only stale entries are hit. Every stored FSN then lies within one lap of the tail, so
equality compares are exact. The scrub is decided from the tail register alone, so it does not
wait for the s2 write and repeats while the tail stays. The push of the block with FSN ``tail[T]``
in c is not affected.

Modes, quiesce and walks
------------------------

The mode register resets to single thread. A change can go between any two of the three modes,
and every change runs the same sequence. A CTRL write in first access cycle a whose new
``mode_req`` differs from the current mode, while ``quiesce`` is clear, starts a change. A FLUSH
write of kind 1 accepted in cycle a starts the same sequence and keeps the mode.

#. From cycle a+1 ``quiesce`` is set, ``mode_pending`` for a change or ``flush_busy`` for a
   flush is set, and ``pred_enable`` is 0 for both threads.
#. In every quiesce cycle q outside a clean walk the unit checks, on the register state at the
   start of q, that the FTQ is empty, that the fetch output stages are empty, that no valid block
   is in s1 or s2, that training is idle, that the pre-computation path is idle and that no
   selective walk is pending or running. Instruction cache issue, training writes and selective
   walk steps go on meanwhile and use the idle prediction slots. Redirects update the restart PC
   and context, and retire goes on.
#. In the first cycle q in which the check passes, the epochs of both threads increment (visible
   from q+1). The clean walk runs in cycles q+1 to q+2048 exactly as at reset, row i in cycle
   q+1+i.
#. At the end of cycle q+2048 the mode takes the new value, and ``quiesce``, ``mode_pending`` and
   ``flush_busy`` are cleared. The first prediction slot can be granted in cycle q+2049, in
   partitioned mode only to the thread that owns that cycle.

A snoop never sees the mode change between its stages. The FTQ is empty at the start of every
cycle from q to q+2048, so every snoop seen in those cycles is dropped in P0, and no snoop
is in P1 or P2 in q+2049. This matters because the stride table forms its index from the mode in
P1 for the compares and again in P2 for the update.

Every change resets the same state, whichever modes it joins. The clean walk zeroes every RAM
row and, in its first cycle, clears the flop tables (L0, both return stacks with ``cvalid``,
producer windows, dependence table, learning queues, stride table, POT, PBT, update queues,
accumulators and allocation filters), sets the use-alternate counters to 8 and clears the
replacement pointers (the L0 pointers, the BTB victim counters and the POT pointers). The started
flags, ``pc_r``, ``ctx_r``, the ASID maps and their victim pointers, the FSN counters, the
histories, the return-stack pointers and depths, the credit windows, ``last_winner``, the cache
turn, the cycle parity, the correspondence unit's wait marks and the dependence table's learning
turn are kept. A thread 1 that was started before a change into
single-thread mode therefore predicts again from its ``pc_r`` after a later change out of it. The
FTQ is empty, so its new bases and sizes take effect without moving any block.

``pred_enable[T]`` is 0 while quiesced, while a clean walk runs, and while a selective walk of T
is pending or running. Each thread has an 8-bit epoch, 0 after reset, that increments when a walk
covering that thread starts: in the drain cycle q of a clean walk (visible from q+1) and at the
end of cycle a+2 of a selective walk requested in a (visible from a+3, or from a'+3 after a
restart in a' = a+1). A restart of a selective
walk does not increment it again (Selective walk). The reset walk leaves the epochs at 0. The epoch is kept per thread so that a walk of one thread never drops another
thread's training, which partitioned mode needs for bit-identical streams. Eight bits suffice,
because a stale update passes only if its block stays in flight across a multiple of 256 walks.

Clean walk
~~~~~~~~~~

In walk cycle i (0 to 2047) row i of every RAM array whose depth exceeds i is written zero: the
four BTB way arrays, the bimodal array, the twelve TAGE arrays and the ITTAGE control and target
arrays. The L0 is cleared in every walk cycle and the other flop tables in the first. A clean walk
covers both threads, takes every cycle, is charged to both threads and grants no slot. It runs at
reset, for a mode change and for FLUSH kind 1.

Selective walk
~~~~~~~~~~~~~~

A selective walk removes one selection of thread T from every predictor table: the whole thread
(flush kind 2), T and privilege P (kind 3), or T and context ID C (kind 4 and a context-ID
reuse). An entry matches when it is valid, its context has thread T and, for kind 3, privilege
P, or for kind 4, context ID C. Each thread has its own walker, so the walks of the two threads
run independently and can overlap. The walk is requested in cycle a, the first access cycle of
the FLUSH write or the cycle that accepts the reusing redirect.

=========  ======================================================================================
Cycle      What happens for thread T
=========  ======================================================================================
a+1 on     The walk is pending. T predicts nothing, takes no new write slot, and its records in
           the training stage train nothing. T's snoops are dropped in every stage, every chain of
           T is aborted and none is launched. This lasts until the walk ends. A two-cycle write
           slot of T whose first cycle was at or before a still completes its second cycle
           with all its writes, also in a+2 in partitioned mode
a+2        At the end of the cycle T's update queue, accumulator and allocation filter are
           cleared, T's epoch increments (Selective walk gives the restart cases) and the stale
           bits of T's FTQ entries are set. T's last
           block in s0 (at most in cycle a) has passed s2 with the old epoch
w = a+3    The walk runs. At the end of w the flop clear removes every matching entry from the
           state at the start of w. A write of cycle w (a repair push, a committed-stack write,
           an L0 allocation) lands after it, and an L0 allocation in w chooses its entry from the
           state at the start of w. The RAM steps can start in w
=========  ======================================================================================

The flop clear covers the L0, T's return-stack queue and committed stack (pointers, depths and
``cvalid`` are kept), T's producer window, the dependence table, T's learning queue (all of
it), the stride table, the POT, the PBT and the use-alternate counters of the covered contexts
(set to 8). A selective step never meets a clean walk cycle. A return-stack queue entry that
the clear removes at a live top leaves ``top_valid`` set, so a return reads the invalid entry and
makes no return-stack prediction. When a partitioned second write cycle meets its thread's queue
clear, the entry's writes are made and the clear empties the queue. A held thread learns nothing,
pushes no learning request, and its learning
queue is emptied from a+1. A learning write of another thread in cycle w brings back no link that
the clear removes, and only a way that it allocates becomes valid. The producer window keeps the
holes that the clear leaves and is not compacted. A kind 4 flush leaves the ASID's map entry in
place, because the thread can still be running that ASID, and an entry freed while its context
ID is in use would let a later ASID take that ID without a walk and see entries trained after the
flush. Nothing in the map or the histories changes, and in the FTQ only the stale bits of a+2.

The RAM part has N steps, j = 0 to N-1 in order, with N = 2048 in single-thread mode and 1024 in
the other modes. In the first cycle of step j, row r(j) of every array that has one is read. The
array compares the row in the next cycle, and in the second cycle of the step it writes the row
zero when it held a matching entry. An array whose row held no matching entry is not written.
Each row of these arrays holds exactly one entry, so no merge is needed. The ITTAGE target arrays
are neither read nor written, because a zero control entry never hits. Every array group (BTB
ways, bimodal, TAGE tagged, ITTAGE control) has one ``chj_walk_step``, which decodes the clean
and selective rows from ``walk_t``, registers the selection for the compare and keeps the
per-thread compare for the partitioned write, while the compare itself stays with the array.

====================  ===================  ===================  ========================
Array (rows)          Single thread        Shared               Partitioned
====================  ===================  ===================  ========================
BTB way (1024)        j, for j < 1024      j, for j < 1024      {T, j[8:0]}, j < 512
Bimodal (2048)        j                    {T, j[9:0]}          {T, j[9:0]}
TAGE array (1024)     j, for j < 1024      j, for j < 1024      {T, j[8:0]}, j < 512
ITTAGE control (256)  j, for j < 256       j, for j < 256       {T, j[6:0]}, j < 128
====================  ===================  ===================  ========================

In shared mode the top bimodal index bit is the thread, so T's rows all lie in T's half.

The steps use T's slots. In single-thread mode thread 0 is never contested, so step j reads in
cycle w+2j and writes in w+2j+1. In shared mode ``walk_request[T]`` takes part in arbitration
like an allocating write (two-cycle slot, hold rule, credits), and each step's second cycle
directly follows its first without arbitration. In both modes the write uses the compare of the
RAM output of that cycle. In partitioned mode step j reads in an own cycle e and writes in e+2,
and the next step reads in e+4. The first read is the first own cycle at or after w, so the walk
takes 4096 cycles from that read. The array keeps each thread's compare in a flag of its own,
loaded in e+1 and used in e+2. No write to a walked row can come between a step's two cycles:
the second cycle is not arbitrated, the other thread's own cycle in partitioned mode reaches only
the other half, and no write of another thread ever carries T's context.

The walk ends at the end of the second cycle z of its last step. From z+1 T can predict again
(in its next own cycle in partitioned mode) and its records train again, and
``STATUS.thread_walk[T]`` reads 0, as does ``flush_busy`` when it was set only for this walk.

A context-ID reuse of T in a cycle a' in which T's walk is pending or running restarts it (a
FLUSH of T is refused then). The selection becomes the whole thread T and the sequence above
starts again from a'+1, with a queue clear at the end of a'+2, a new flop clear in a'+3 and steps
from j = 0. A step whose read was done completes its write with its old selection. Two requests of one thread in one
cycle (a FLUSH and a reuse) give one walk of the whole thread. A restart keeps the events of the
first request that happened up to a' and replaces the later ones: a restart in a' cancels the
first request's queue clear and flop clear when they fall after a'. Every queue clear empties the
queue and sets the stale bits, but the epoch increments only at the first queue clear after the
walker was idle (at a+2, or at a'+2 when a restart in a' = a+1 cancels that clear). T predicts
nothing from the first request until the walk ends, so no block of T carries an epoch newer than
that clear, and restarts cannot wrap the epoch.

Flush commands
~~~~~~~~~~~~~~

A FLUSH write is judged in its first access cycle a, on the state at the start of a, with
unstrobed bytes read as 0. Every write is either carried out or refused with PSLVERR and no
effect. Nothing is queued.

======================================  ==============================================================
FLUSH write                             Outcome
======================================  ==============================================================
Kind 0, 5, 6 or 7                       PSLVERR
Any kind while ``quiesce`` is set       PSLVERR
Kind 1                                  Accepted. The drain and clean walk sequence above, also during
                                        the reset walk or a selective walk, for which the drain waits
Kind 2 to 4 while the reset walk runs   PSLVERR
Kind 2 to 4 of thread 1 in single-      PSLVERR, because thread 1 holds no state in that mode
thread mode
Kind 2 to 4 of T while a selective      PSLVERR. The other thread's walks never refuse it
walk of T is pending or running
Kind 3 with privilege 2                 PSLVERR
Kind 4 with an ASID that T's map        Accepted. Nothing is walked, and ``flush_busy`` stays 0
does not hold at the start of a
Other kind 2 to 4                       Accepted. A selective walk of T is requested in a
======================================  ==============================================================

``flush_busy`` is set from a+1 until the walk of an accepted command has ended. A walk requested
by a context-ID reuse sets ``thread_walk[T]`` but not ``flush_busy``. A walk stalls prediction of
the threads it covers, and their retire records train nothing until it ends.

Partitioned mode
----------------

Partitioned mode gives each thread half of every table and its own cycles on every shared port,
so that no register read by a decision about thread 0 is written by a decision about thread 1.
Even cycles belong to thread 0 and odd cycles to thread 1, counted from cycle 0 after reset. The
split is:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Resource
     - Thread T's part
   * - Prediction, write and walk slots
     - T's own cycles, as under slot arbitration. A two-cycle slot from own cycle e ends in e+2
   * - Main BTB
     - Sets ``{T, w[8:0]}`` and victim counter ``victim[T]``
   * - Bimodal
     - Rows with top index bit T, as in shared mode
   * - TAGE and ITTAGE
     - Rows with top index bit T, in every table and slot
   * - L0 BTB
     - Entries 32T to 32T+31 and pointer ``l0_ptr[T]``
   * - FTQ
     - Half T (32 entries), as in shared mode, and T's own fetch output stage, shown on the port
       in T's own cycles
   * - Return stack, histories, use-alternate counters, ASID map, update queue, accumulator,
       allocation filter, producer window, learning queue
     - Per thread in every mode
   * - Dependence table
     - Sets ``{T, H[4:0]}``, with the tag and context of the other modes. The shared read port
       is granted, in an own cycle of T, to T's head learning request when T is urgent, or else
       T's lowest chain that needs a link read, or else T's head learning request. Its data cycle
       is the next cycle, the other thread's, in which a granted chain of T decides. A learning
       request counts as written in its grant cycle. Urgency of the other thread does not
       matter. Launch reads keep their own port per lane
   * - Stride table, PBT
     - Entries ``{T, H[3:0]}``, with the tag and context of the other modes
   * - POT
     - Entries 16T to 16T+15 and pointer ``pot_ptr[T]``
   * - Chain table
     - Entries 4T to 4T+3, so tag bit 2 is the thread. A launch of T takes the lowest free
       entries of T's four, lane 0 first
   * - Address generators
     - Both serve only the cycle's owner: the response handled in the cycle when its chain is
       the owner's, then the owner's chains that want a load, in index order. A chain of the
       other thread keeps its value and waits for its own cycle
   * - Completion port
     - In an own cycle of T, the response handled in the cycle when its chain is T's, or else
       T's lowest chain that waits to complete. A load-to-jalr response handled in the other
       thread's cycle makes its chain wait to complete
   * - Pre-computation request port
     - T's queue (2 entries), its oldest entry presented and transferable only in T's own cycles
   * - Events of chains, snoops and responses
     - Counted on the thread of the chain, snoop or tag. A response with a tag that is not
       outstanding counts ``pcl_rsp_dropped`` on the thread of tag bit 2, also for tags 8 to 15

The redirect, retire, snoop and response ports, the ERR flags and the counters stay shared, and
every record on them is handled by its own thread's state. An address that T's chain gets in own
cycle g is pushed at the end of g and presented from g+2. The first request of a chain launched
in L therefore appears in g+2 for T's first own cycle g at or after L+1, and the request after a
response of cycle r in g+2 for T's first own cycle g at or after r+1.

A selective walk of T in partitioned mode reaches only T's rows and T's flop entries, and uses
only T's cycles. FLUSH kind 1 and mode changes cover both threads.

With these rules thread 0's fetch requests and pre-computation requests, each with its payload
and transfer cycle, are bit-identical whatever thread 1 does, whether idle, aliasing, flushing its
own contexts or changing ASIDs, under four conditions: the instruction cache and the load
pipeline answer thread 0 (``i_fetch_ready`` in even cycles, the thread 0 stall hint, and the
responses to thread 0's tags with their cycles) independently of thread 1, the core presents
thread 0's redirects, retire records and snoops in the same cycles whatever thread 1 does (the
redirect ports, the retire lanes, the snoop lanes and the response port are shared, so thread 1
must never delay thread 0 on them), the state at the start of partitioned mode is the same, and
no APB write other than thread 1's FLUSH commands differs. The cycle at which a mode change ends depends on when both threads have drained, so a
comparison starts in partitioned mode.

Cycle rules for the reference model
-----------------------------------

==================================================================  ===========================================================================
Event                                                               Timing
==================================================================  ===========================================================================
Block enters s0                                                     In the cycle the arbiter grants its thread a prediction slot
s1, s2                                                              The next two cycles
Override in s2 in cycle c                                           The thread can be granted again in c+1, so its slots in c-1 and c are lost
Taken L0 hit in s0 in cycle c                                       The target block can enter s0 in c+1 (no bubble)
FTQ write                                                           End of the s2 cycle, tail advances then
Block presented to the instruction cache                            At the earliest two cycles after its FTQ write
Redirect, retire record or snoop presented in cycle c               Seen by every unit in c+1, the cycle of the redirect, record or snoop
Mispredict or start redirect in cycle c                             Pipeline blocks of the thread in c discarded, next grant of the thread in c+2
Replay redirect in cycle c                                          Issue rewinds at the end of c, prediction is unaffected
Retire record in cycle c                                            Head advances at the end of c, training sees it in c+1
L0 write in cycle c                                                 Visible to a lookup in c+1
RAM table write in cycle c (training or walk)                       Visible to a read in c+1
Training write                                                      Only in a write slot of its thread, never with a prediction
Two-cycle write slot from cycle c                                   Read in c, write in c+1 (own next cycle in partitioned mode)
History update by the s0 block of cycle c                           Seen by the s0 block of c+1
Mispredict or start redirect in cycle c                             Checkpoint read in c, history and return stack repaired at the end of c+1
Retire record accepted in cycle c                                   Committed return stack, bottom pointer and use-alternate counter updated at the end of c+1
Clean walk                                                          2048 cycles from its first cycle, row i in cycle i
Reset walk                                                          Cycles 0 to 2047, first grant in cycle 2048
Return-stack update by s2 in cycle c                                Read by the s2 block of c+1
POT update by s2 in cycle c                                         Seen by the s2 check of c+1, and by the check of the same block for O before the jalr
PBT write by a chain completing in cycle c                          Seen by the s2 check of c+1
Dependence table update by a learning request granted in cycle g    In the table at the start of g+1 (written in the arrays at the end of g+1)
Shared-port grant in cycle g                                        From the state at the start of g; set as at the start of g; chain decides at the end of g+1
Snoop seen in cycle c (presented in c-1)                            FTQ check in c, window, learning request and launch read address in c+1, launch data, stride update and launch at the end of c+2
Chain launched in cycle L                                           First address generated in L+1 at the earliest, first request presented in L+2
Pre-computation response in cycle r                                 Handled in r+1. Next address in r+1, next request presented in r+2 at the earliest
Completion in cycle c                                               PBT and POT written at the end of c
Wait squash in s2 in cycle c                                        No grant of the thread in c+1 to y, where y is the wait's end, at most c + wait_limit
Retire record accepted in cycle c                                   PBT confidence update and load-to-jalr window lookup in c+1
Selective walk requested in cycle a                                 T stops in a+1, queue cleared and epoch visible from a+3 (Selective walk gives restarts), flop clear at the end of a+3, steps from a+3
Selective walk step from cycle g                                    Read in g, write in g+1 (own next cycle g+2 in partitioned mode), 1024 steps (2048 in single-thread mode)
Selective walk whose last step writes in cycle z                    T can be granted from z+1
FLUSH kind 1 accepted in cycle a                                    As a mode change started in a, without a change of mode
Partitioned mode                                                    Even cycles thread 0, odd cycles thread 1, for every slot, port and shared read
Cache-slot choice for T in cycle c, partitioned                     Only when c is not T's own cycle, presented in c+1 and T's later own cycles
Event in cycle c                                                    Counter visible to an APB read whose first access cycle is c+1 or later
Stall hint presented in cycle c                                     Used by the slot choice and the cache-slot choice of c+1 only
==================================================================  ===========================================================================
