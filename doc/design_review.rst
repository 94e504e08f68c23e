Chojnice-BPU design review
==========================

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete
cases through it and reported only faults that they could show. A second review of the plan
added cases 14 to 18. Cases 19 to 24 were found while the history, return-stack, TAGE, register and
isolation designs were worked through against the specification, and were reviewed the same way.
Cases 25 to 33 were found in a read of the feature-complete RTL, its known issues and its measured
figures, case 34 in the block's timing after them, and case 35 in the first layout of the BTB.
Cases 36 to 39 were found at the ports of release 1.0, and cases 40 to 43 in two reviews of their
fixes. Each fix below is part of the
specification. The state column says whether the fix is in the RTL that exists today. The last
column names what covers the fix. A top-level test is named with its seed, as a line of
``dv/tests/top_tests.txt`` (``make test-top``), and so is a program test of
``dv/tests/program_tests.txt`` (``make test-programs``) or a run of ``dv/tests/perf_tests.txt``
(``make perf``). A unit test is named with its make target and testbench file, a proof as
``file.sby:task`` of ``make formal`` or ``make formal-long``, an assertion by its label, and a
mutant by its row of ``dv/mutants/mutants.tsv``. The verification document describes each of
them. Where no test checks a part of a fix, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 29 8 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - State
     - Test or run
   * - 1
     - Single thread, cache stalled, FTQ at 63 with blocks in s0, s1 and s2. The s2 block is
       written after the s0 full check, so FSN h+64 overwrites the unretired head.
     - high
     - A thread predicts only while its occupancy plus its blocks in s1 and s2 is below its
       share. Squashed blocks return their reservation.
     - built
     - Top-level ``replay_full`` (seed 21) and ``replay_keeps_tail`` (seed 131) fill a share with
       blocks in every stage. The assertion ``a_write_not_full`` of ``chj_ftq_ptrs`` fails on a
       write at a full share in every top-level and program test, and mutant 8 of
       ``dv/mutants/mutants.tsv`` (``reserved[t] < share[t]`` made ``<=``) is caught by
       ``replay_keeps_tail`` seed 131. ``make test-ftq`` test ``full_and_empty``
       (``dv/unit/ftq/tb_ftq.cpp``) fills a share in single-thread and shared mode on the FTQ
       alone, without the arbiter's count of s1 and s2.
   * - 2
     - A call's push retires while its entry is still the top, then 40 leaf calls wrap the
       allocation onto it. Or a checkpoint names a freed entry that wrong-path calls reused. The
       repair is not exact.
     - high
     - Bottom-of-stack scheme. Entries free when their push retires, indices carry a lap bit,
       and a top below the bottom reads the committed stack at the speculative depth. A
       ``top_valid`` flag is cleared as soon as the top falls behind the bottom, so a top left
       behind by 40 retired leaf calls never looks live again after the lap bit wraps.
     - built
     - ``make test-ras`` tests ``row2_leaf`` (seed 1, the caller's return predicted after 40 and 70
       leaf calls) and ``row2_repair`` (seed 2, a restored top that is no longer live) in
       ``dv/unit/ras/tb_ras.cpp``, and ``ras.sby:prove`` in ``make formal`` (pointers and top flag
       after every repair). Program tests ``deep_calls`` (seed 17) and ``call_leaf_loop`` (seed
       15), and the model's repair check of the history and return stack after every mispredict
       and start (``dv/model/chj_repair_check.cpp``) in every top-level test.
   * - 3
     - One block writes a checkpoint and metadata per cycle while two retire lanes and two
       redirects read. Single-port arrays cap prediction at 0.5 blocks per cycle.
     - high
     - 1R1W arrays, checkpoints banked by FTQ half, metadata by half and FSN bit 0. The plan
       kept metadata within 400 bits. It is now 410 bits (``meta_t``), counted in the storage
       table of the architecture guide, after the pre-computation and context fields were added.
     - built
     - ``make test-ftq`` test ``two_retires_two_redirects`` (``dv/unit/ftq/tb_ftq.cpp``, which
       requires redirects of both threads and two block ends in one cycle). Top-level
       ``two_thread_redirect_retire`` (seed 161, one block per cycle with both lanes retiring and
       both threads redirecting in one cycle) and ``perf_loop_kernel`` (seed 31) in ``make perf``.
       The width is not checked against a bound.
   * - 4
     - A call block in s2 and its one-block callee's return in s1. The return reads the stack
       before the push and predicts the caller's return address every time.
     - high
     - The return-stack top is read in s2, and the s2 update of cycle c is seen by the s2 block
       of c+1.
     - built
     - ``make test-ras`` test ``back_to_back`` (seed 3, ``dv/unit/ras/tb_ras.cpp``, 200 call blocks
       each followed at once by its callee's return, on both threads), and program tests
       ``call_leaf_loop`` (seed 15) and ``call_leaf_loop_l0`` (seed 16), which fail when
       ``ret_mispredict`` rises after warm-up (``ret_clean=6000``).
   * - 5
     - Redirect at (f, k). An indirect jump or jal at k gets no path-history bits, and a wrong-path
       O after k in block f launches a chain whose result later matches.
     - high
     - Every squash compares (FSN, slot) with (f, k), for chains, PBT, POT and snoops. The path
       history takes k's taken effect whatever its type.
     - built
     - Top-level ``path_repair`` (seed 201, the model's history after each taken redirect of types
       jal, jalr, call, indirect call and return, checked against the test's own calculation from
       the checkpoint), ``hist.sby:prove`` in ``make formal`` (the path bits of k applied for
       every taken type), ``make test-hist`` test ``path_repair`` (seed 5,
       ``dv/unit/hist/tb_hist.cpp``), ``make test-corr`` test ``squash`` (seed 6,
       ``dv/unit/corr/tb_corr.cpp``, mispredicts, replays and starts with live results and chains),
       ``corr.sby:prove_recent`` in ``make formal`` (a used result carries the FSN of the newest
       instance of its O left by the squashes, or the one before it for lookahead) and program
       test ``pce_redirects`` (seed 63, redirects with chains in flight, at least one chain
       aborted).
   * - 6
     - A replay at a full share, or a mode change with unissued blocks. Full and quiesce also
       blocked cache slots and training writes, so the FTQ never drained.
     - high
     - Full, quiesce and flush gate prediction slots only. Cache slots need a waiting block and
       no stall hint, and a redirect of the same cycle cancels a choice that it squashes
       (architecture guide, issue to the instruction cache). Training writes use idle slots
       during a quiesce.
     - built
     - ``make test-ftq`` test ``replay`` (seed 4, replays at a full share with the cache stalled).
       Top-level ``replay_full`` (seed 21), ``replay_keeps_tail`` (seed 131) and ``mode_change``
       (seed 51), each under its cycle watchdog.
   * - 7
     - The first start redirect after reset found an empty FTQ and was dropped as out of range,
       so the thread never started. An interrupt during a quiesce was lost the same way.
     - high
     - A start redirect is never range-checked and is accepted in any state. Same-cycle retire
       records are applied first.
     - built
     - ``make test-ftq`` test ``start_any_state`` (seed 5). Top-level ``start_any_state`` (seed 31:
       cycle 0, the reset walk, a quiesce, a block-end record in the same cycle) and
       ``start_same_cycle_block_end`` (seed 151). ``ftq_ptrs.sby:prove_small`` in ``make formal``
       proves that a start is accepted without a range check and after the same cycle's retire
       records (``ap_redirect``).
   * - 8
     - A user-mode O launches a chain, then an ecall moves the thread to supervisor mode. The
       chain's load is translated in the new context and its kernel result is used by the user.
     - high
     - Chains abort on any context change and on any flush covering the thread. Requests carry
       privilege and ASID, and the load pipeline translates in them.
     - built
     - Top-level ``chains_context`` (seed 251, context changes with chains in flight) and
       ``chains_flush`` (seed 291, ASID flushes with chains in flight), both compared with the
       model. No test checks the privilege and ASID of a request against the load pipeline's
       translation.
   * - 9
     - A block predicted before a context-ID reuse walk retires after it, and its whole-entry
       write restores the flushed entry under a context ID that now means another ASID.
     - high
     - Walk epoch. Each block records its thread's epoch, and an update with another epoch is
       dropped.
     - built
     - Top-level ``flush_epoch`` (seed 311): a block predicted before a selective walk retires after
       it, the model must drop its record for its epoch, and the design must then fetch the jump's
       window as a fall-through block. ``epoch_drop`` (seed 141) covers the mode-change walk, but
       its stale record is dropped as out of range, so it does not reach the epoch check.
   * - 10
     - An indirect call mispredicts and several wrong-path copies of O push the correct-path O
       out of a two-deep POT entry, so no lookahead result is ever usable.
     - high
     - Each POT entry keeps the last eight instances, newest first, and a squash drops the
       younger ones from the front.
     - built
     - The ``vcall_*`` program tests (seeds 6 to 11, 19, 60 and 61) and ``pce_redirects`` (seed 63),
       with wrong-path fetch and indirect mispredicts, compared with the model, ``make test-corr``
       test ``squash`` (seed 6) against its own scoreboard, the assertions ``a_newest_first`` and
       ``a_drop_prefix`` of ``chj_corr_pot`` in ``make test-corr`` and every top-level test, and the
       pre-computation runs of ``make perf``. ``corr.sby:prove_shadow`` checks the lists with two
       instances, and a list that loses an instance still passes it. No test requires a POT entry
       to hold eight instances.
   * - 11
     - A three-load lookahead chain completes after the next instance's jalr reaches s2, and a
       list's self-link chain tagged simple matches the current instance with the next object's
       target.
     - high
     - Chains read their next link while a load is outstanding, a confident jalr may wait in s2
       up to ``wait_limit``, and a self-link step makes the chain lookahead (at most one).
     - built
     - Program tests ``pce_late_completion`` (seed 62, waits that end on the chain) and
       ``pce_list_selflink`` (seed 67, at least 50 used results and 80% of them correct),
       top-level ``selflink_list`` (seed 451, each simple and lookahead result checked against the
       list as it is written and used), ``make test-corr`` test ``wait`` (seed 5) and the
       pre-computation runs of ``make perf``.
   * - 12
     - A thread 1 flush walk takes every slot for over 2,048 cycles, and heavy training writes
       fall outside the credits, leaving thread 0 about a third of the slots.
     - high
     - Training writes and walk cycles are charged to the owning thread's credits. A clean walk
       takes 2,048 cycles. A selective walk takes 2,048 two-cycle steps in single-thread mode,
       because the bimodal table is now tagged and walked too, and 1,024 steps over the
       thread's half in the two SMT modes, two cycles each in shared mode and four in
       partitioned mode.
     - built
     - ``perf_share_loop_hostile`` (seed 32) in ``make perf`` for the heavy-training half, program
       test ``walk_share_loop_hostile`` (seed 34), which reads thread 0's share over APB inside
       thread 1's flush walks and fails below 45%, and top-level ``walk_rows`` (seed 461), which
       requires each selective walk to last its steps (2,048 two-cycle steps in single-thread
       mode, 1,024 in shared mode and 1,024 four-cycle steps in partitioned mode).
   * - 13
     - The 256-link dependence table needs up to seven reads and four writes per cycle, which no
       single-port macro gives, and as flops it was missing from the budget.
     - high
     - Flops with 37-bit links (hashed consumer PCs), three read ports, one write port and
       learning queues. It may be laid out as its own unit. Row 31 moves the links into arrays.
     - built
     - Replaced by row 31, whose tests cover the table. The program tests print the
       dropped-snoop and dropped-learning counters after each dispatch program.
   * - 14
     - A driver's device-register load is learned as a producer. Its chain reads a FIFO register
       through the pre-computation port and pops an entry that the driver never sees.
     - high
     - The load pipeline answers "no translation" without any access for every address outside
       ordinary idempotent main memory, also with translation off.
     - built (port contract and core model)
     - Program test ``device_fifo`` (seed 18), whose core model answers every device address with
       no translation and fails the run on an access there or a lost FIFO entry.
   * - 15
     - A fall-through block ends in the first half of a 4-byte instruction and a mode change
       stops prediction before the next block. The instruction never completes, the FTQ never
       empties and the quiesce hangs.
     - high
     - Every block whose end type is none requests the halfword past its end, and the core
       completes a straddling instruction with it and skips that halfword in the next block.
     - built (request length)
     - Top-level ``straddle_mode_change`` (seed 111), and the ``straddle`` program test (seed 12)
       without a mode change.
   * - 16
     - Tenant A trains a bimodal counter and fills the return stack, then the OS switches the
       thread to tenant B. B follows A's counter and returns to A's addresses, and an ASID flush
       leaves both in place.
     - high
     - Bimodal rows and return-stack entries carry the full context. A mismatched row reads
       ``2'b10``, a mismatched return makes no return-stack prediction, and selective flushes
       cover both.
     - built
     - Top-level ``bimodal_tenant`` (seed 121) for the bimodal part, ``make test-ras`` test
       ``context`` (seed 8, ``dv/unit/ras/tb_ras.cpp``, a return in another context makes no
       prediction) for the return stack, and top-level ``asid_flush_tenant`` (seed 321) for both
       after an ASID flush. Mutants 10, 11 and 18 of ``dv/mutants/mutants.tsv`` (stuck bimodal
       index and context registers) are caught by ``bimodal_tenant`` seed 121.
   * - 17
     - In partitioned mode a thread 1 ASID reuse walk advances a global epoch, so thread 0's
       in-flight updates are dropped and its later predictions change.
     - high
     - The epoch is kept per thread and advances only when a walk covers that thread.
     - built
     - Top-level ``part_flush_training`` (seed 341, thread 1 flushes beside thread 0's training in
       partitioned mode, thread 0's epoch must not move) and ``make isolation``
       (``dv/tests/isolation_tests.txt``).
   * - 18
     - A replay at block 12 drops O's instance in block 14 from the POT while block 14 is sent
       again without being predicted. The jalr in block 16 then uses block 10's result.
     - high
     - A replay keeps the tail, the younger blocks, the histories, the return stack and the POT,
       rewinds only the issue pointer, and discards the thread's chains and PBT results whose O
       is at or after (f, k).
     - built
     - Top-level ``replay_keeps_tail`` (seed 131) and ``make test-ftq`` test ``replay`` (seed 4) for
       the FTQ part, program test ``pce_replay_live`` (seed 64), ``make test-corr`` test
       ``squash`` (seed 6) and ``corr.sby:prove_recent`` in ``make formal`` for the
       correspondence part.
   * - 19
     - The return-stack bottom advanced on every retired call, but a block can push for a call
       that turns out to be a jump to the same target and draws no redirect. The push never
       retires, the live count stays at 31 and the thread never predicts again.
     - high
     - The bottom advances on a block-end record whose block, as stored in the FTQ after any
       truncation, ends in a call (``ras_push`` in the training record), so it follows the
       pushes and not the retired instructions.
     - built
     - ``make test-ras`` test ``random`` (seed 9, ``dv/unit/ras/tb_ras.cpp``), which requires
       pushed calls retired as jumps, and ``make test-ftq`` test ``repair`` (seed 15, the push flag
       of each record after truncations).
   * - 20
     - The unarbitrated second cycle of a two-cycle write slot takes two slots in a row from the
       other thread, so a thread at 16 of 32 falls to 14.
     - medium
     - An allocating update is held, with its thread's predictions, while the other thread is at
       16 or below and wants slots. Of two threads that would hold each other, only the one that
       would win a contested cycle by alternation is released, and the other wants nothing until
       the hold lets it go, so a thread that wants in every cycle of a window gets 15 of them.
     - built
     - The assertion ``a_minimum_share`` of ``chj_smt_arb`` in every top-level and program test,
       ``smt_arb.sby:prove_small`` in ``make formal`` (a 20-cycle window with a floor of 9) and
       ``smt_arb.sby:bmc`` in ``make formal-long`` (full size, bounded at depth 30, short of the
       depth that reaches the floor), top-level ``hold_mutual`` (seeds 351 and 352), the model's
       directed cases ``TestTwoCycleHold`` and ``TestMutualTwoCycleHold``
       (``dv/model/test_model.cpp``, ``make test-model``), and ``perf_share_loop_hostile`` (seed
       32) in ``make perf``.
   * - 21
     - A mispredict at (f, k) below a pending replay slot k' sent f again from its start, and a
       second replay of f replaced the first. Either way the core received bytes twice or never.
     - high
     - The pending replay is cancelled and f is not sent again (a skip when issue has not reached
       f), and an older pending replay stays in force.
     - built
     - ``make test-ftq`` tests ``corners`` (seed 14) and ``soak`` (seed 13),
       ``ftq_ptrs.sby:prove_small`` in ``make formal`` (``ap_pending``, a pending replay between
       issue and tail), and ``ftq.sby``'s ten step tasks in ``make formal`` (no block lost or sent
       twice).
   * - 22
     - A failed ITTAGE allocation wrote nothing, so four candidates with u = 1 stayed in place
       until each mispredicted as provider.
     - low
     - A failed allocation clears the useful bit of every candidate.
     - built
     - No test checks this row directly. The top-level and program tests compare every indirect
       prediction with the model.
   * - 23
     - One use-alternate counter per thread is trained by every context of the thread, so a
       tenant pushes it to 15 and another tenant's weak providers then give the alternate
       direction. A reused context ID keeps the counter of the ASID it replaced.
     - medium
     - One counter per context, set to 8 by the flushes that cover the context.
     - built
     - Top-level ``use_alt_two_lanes`` (seed 513, two use-alternate steps of one or two contexts
       in one cycle), ``cid_reuse_nine`` (seed 331) and ``asid_flush_tenant`` (seed 321). Every
       top-level test compares the directions with the model.
   * - 24
     - A FLUSH by ASID freed the map entry while the thread still ran that ASID. A later ASID
       took the free context ID without a walk and hit entries trained after the flush.
     - high
     - A flush by ASID leaves the map entry in place, so a context ID is only handed to another
       ASID by a reuse, which walks it.
     - built
     - Top-level ``asid_flush_tenant`` (seed 321, the map keeps the ASID on its context ID after
       the flush) and ``cid_reuse_nine`` (seed 331).
   * - 25
     - Partitioned mode, thread 0 alone: two jumps at the same slot in windows 16 KiB apart map to
       one BTB set of thread 0's half, and the tag does not hold window bit 9, so the second hits
       the first's entry and predicts its target. The dependence, stride and PBT tables lose a
       hash bit the same way.
     - medium
     - Every bit that the partitioned index gives up is kept in the tag, in every mode: BTB tag
       {w[9], ...} of 17 bits, a 12th TAGE and a 10th ITTAGE tag bit, producer tag H[9:5],
       stride and PBT tags H[9:4].
     - built
     - Top-level ``part_alias_16k`` (seed 361, a tag without window bit 9 makes the second jump
       of a pair hit the first one's entry) and program test ``pce_part_alias`` (seed 69), which
       requires 100 launch reads that meet a dependence link and 100 that meet a stride entry one
       dropped bit away, and 100 jalr blocks whose PBT entry holds a jalr one dropped bit away. No
       test requires a TAGE or ITTAGE entry one dropped bit away.
   * - 26
     - ``vcall_array_random``: the two-entry learning queues share the third dependence-table
       read port with the chains' read-aheads and overflow, so 18,535 drops were counted against
       14,254 snoops, and the one counter mixed dropped snoops, learning requests and launch
       candidates.
     - medium
     - Learning requests whose link is already saturated in the producer's own launch read are
       filtered. The queues hold 8 entries, and a thread with 4 or more queued takes the shared
       port ahead of the chains. ``learn_dropped``, ``launch_dropped`` and ``learn_filtered``
       count apart from ``snoops_dropped``.
     - built
     - Top-level ``learn_counters`` (seed 351, each of the four counters read other than 0 at least
       four times and compared with the model), and the learning rows of ``make perf``.
   * - 27
     - A block waits in s2 for a chain that completes in the squash cycle itself. The wait mask
       records the chain, no later cycle sees it end, and the thread waits for the whole limit.
     - medium
     - Chains that complete, end or are aborted in the squash cycle are left out of the mask, and
       an empty mask ends the wait at the end of the next cycle.
     - built
     - Program test ``pce_wait_squash_end`` (seed 68), which requires 20 waits whose mask empties
       in their squash cycle and fails when such a wait has not ended one cycle later, and ``make
       test-corr`` test ``wait`` (seed 5, ``dv/unit/corr/tb_corr.cpp``), which requires the cover
       point ``wait_end_empty``.
   * - 28
     - A call that pre-computation predicts correctly part of the time never trains ITTAGE,
       because a block that used a result skipped ITTAGE training. When the result comes late,
       ITTAGE has nothing for the call, and most of the remaining misses counted as FSN
       mismatches.
     - medium
     - ITTAGE is trained on every indirect block and graded on its own prediction, using an
       ``ittage_agree`` bit recorded in s2.
     - built
     - ``make perf`` (``dv/scripts/run_pce_perf.sh``) with the misses split by cause. No test
       checks ITTAGE training on blocks that used a result apart from the comparison with the
       model.
   * - 29
     - ``vcall_array_shuffled`` with pre-computation on: two blocks in flight allocate in one BTB
       set from the same summary read at prediction, pick the same way, and the later write
       erases the earlier return. The allocation filter then keeps the lost return from being
       allocated again, so about 300 returns mispredict.
     - medium
     - Each filter entry records the set and way it wrote, and the victim is the lowest way that
       is empty in the summary, not written by this block, and not named for this set by a filter
       entry of either thread. ``vcall_array_shuffled`` and ``vcall_list_shuffled`` now
       mispredict 15 returns with pre-computation on and off.
     - built
     - Top-level ``btb_victim_in_flight`` (seed 401), which fails when a victim is chosen from the
       summary alone, and ``make perf``, which fails when pre-computation adds more than 10
       return mispredictions to a dispatch program.
   * - 30
     - The gate-level replay of ``chj_pce_port`` showed ``o_pcl_req`` and ``o_transfer_idx``
       unknown in every idle cycle, because the presented request and its queue carry no reset.
     - low
     - An idle port drives zeros on both, and the interface document says so.
     - built
     - ``make gls GLS_UNIT=chj_pce_port`` with ``GLS_TEST=smoke GLS_SEED=1`` and
       ``GLS_TEST=pcl_reset GLS_SEED=231``.
   * - 31
     - ``chj_dep_pred`` kept its 9,472-bit dependence table in flops with three read ports and one
       write port, and its synthesis stopped in technology mapping after more than two hours, so
       the unit had no figure. A learning request read and wrote its set in one cycle and a chain
       acted on its link read in the cycle of the read, so no synchronous array could hold it.
     - medium
     - The links sit in ``chj_ram_1r1w`` arrays, one copy per read port, and the valid bits and
       contexts in flops. Every read takes its address one cycle before its
       data is used (the launch reads from the P1 registers, the shared port from flop state
       only). The table keeps its content rules: a learning request still counts as read and
       written in its grant cycle, its write is made one cycle later and forwarded to the reads
       in flight. Visible changes: a chain acts on a shared-port read one cycle after the grant
       instead of in it, and a lane 1 learning request whose producer is lane 0's load of the
       same cycle is never filtered (replaced by row 32). Chain count, queue depths, ways, sets
       and the other rules stay.
     - built
     - Top-level ``readahead_urgent`` (seed 401), which fails when a chain acts on a shared-port
       read in its grant cycle, ``readahead_contention`` (seed 281), ``learn_counters`` (seed
       351), ``chains_redirect`` (seed 241) and the other pre-computation tests of ``make
       test-top``, the ``vcall_*`` program tests, and ``make synth-units``.
   * - 32
     - ``vcall_list_sorted`` dropped 531 of its 16,895 learning requests with pre-computation on
       and 296 with it off, against 28 before row 31. The load of an object's vtable pointer
       often comes in lane 1 of the cycle in which lane 0 loads the object's pointer, and since
       row 31 such a request was never filtered, so every one reached the queue. With these
       requests filtered by the producer's launch read, the model dropped 24 and 2. Separately,
       ``chj_dep_pred`` kept -210.2 ps from the training records through the jump lookup, the
       filter and the push into the queues in one cycle.
     - medium
     - Every learning request is registered with its producer's flags after the lookup and is
       filtered and pushed in the next cycle (P2 for a load, c+2 for a record accepted in c). A
       lane 1 request whose producer is lane 0's load of the same cycle is filtered with that
       load's launch data, which arrives in that cycle. The table rules of row 31, the queue
       depths, ways, sets and the filter snapshot stay. ``vcall_list_sorted`` now drops 28 of
       16,889 requests with pre-computation on and 3 with it off.
     - built
     - Program test ``learn_lane1_filter`` (seed 70), which requires 500 lane 1 requests filtered
       by lane 0's launch data in the model, the learning rows of ``make perf``, which fail when a
       dispatch program drops more than 1% of its learning requests, and ``make synth-units``.
   * - 33
     - The block timed whole from its unit netlists (``make sta-top``) failed by 1,308.6 ps on
       19,735 endpoints. An execute redirect arrived with the boundary's 40% input budget spent,
       passed the FTQ range check and reached the pipeline's squash, the correspondence unit's
       scrub (taken from the s2 write), the engine's aborts and completion, and the
       correspondence s2 register, all in one cycle.
     - high
     - The redirect, retire and snoop ports are registered at the top, so every rule that names
       the cycle of such an input means the cycle after it is presented, and their relative
       order is kept. The FSN wraparound scrub is decided from each thread's tail register in
       every cycle that starts with the tail on the last FSN of a quarter, so the s2 squash no
       longer reaches the engine through it. A squashed fetch request can be transferred in the
       cycle that presents the redirect and in the next, and the core drops both.
     - built
     - Top-level ``port_register_reset`` (seeds 421 and 422), ``retire_after_redirect`` (seed 431)
       and ``scrub_tail_parked`` (seed 441), every other top-level and program test against the
       model, and ``make sta-top``.
   * - 34
     - With the s0 history update freed from the override and wait, the block timed whole
       (``make sta-top``) kept 215.7 ps on 302 history endpoints, under the 250 ps margin. The
       override valid left the correspondence s2 check about 1,050 ps into the cycle, passed the
       pipeline and then picked each thread's update inside the histories, in front of the fold,
       pointer and buffer logic.
     - medium
     - The histories prepare both next states of each thread ahead of the override valid: the
       thread's own update (a repair, its s0 block or none) and the override's update written
       into that thread's buffer. The override valid only selects between the two. No cycle
       changes.
     - built
     - ``make sta-top`` (no endpoint below 250 ps on commit ``9fe554d``), the assertions
       ``a_override_update`` and ``a_own_update`` of ``chj_hist`` in ``make test-hist`` and every
       top-level test, which compare each prepared next state with the same update formed
       directly from the registers, and top-level ``hist_squash_mix`` (seed 472), whose bins
       count overrides and waits beside s0 blocks, repairs, redirects and mode changes of both
       threads.
   * - 35
     - The routed ``chj_btb`` broke hold at the BC corner by up to 71.7 ps on 214 response
       outputs, and the hold buffers there cost setup at WC. Its port delays were taken from a
       virtual clock whose latency was measured on the tree at the slow corner. OpenSTA gives a
       clock one latency for every corner, so the BC hold checks took the capturing register at
       its WC arrival, later than the fast tree reaches it.
     - medium
     - After the clock tree is built, every port delay of the constraint file, with its figures
       unchanged, is referenced to the clock pin of one of the unit's own registers or macros,
       which the timer propagates at each corner: the pin the tree reaches first for the
       outputs, the one it reaches last for the inputs (``syn/port_clock.tcl``). The final
       timing checks hold again with each far register at the other end of the tree.
     - built
     - The final database of the first ``chj_btb`` layout, timed again with the new reference
       by the flow's ``run`` target: setup +1.3 ps at WC and hold +50.1 ps at BC, against
       -24.6 ps and -71.7 ps before, with the buffers that the old reference had placed, and
       hold +145.5 ps at the outputs and +82.4 ps at the inputs at BC with the far registers at
       the other end. ``make pnr`` of ``chj_ittage``, the second layout of ``chj_btb``
       and the third of ``chj_tage`` (``doc/verification.rst``): every setup and hold slack that
       the flow repairs positive at WC and BC. The far-end hold, which the repairs do not see,
       is -34.4 ps at BC on the BTB and -110.7 ps (WC) and -197.6 ps (BC) on TAGE.
   * - 36
     - Single thread, ASIDs 1 to 8 in the map, a CTRL write starts a mode change, and blocks of
       ASID 1 with confident links are in flight. An execute mispredict brings ASID 9, which
       reuses context ID 0. Under quiesce no walk was requested, so the snoops of ASID 1's older
       loads launched chains whose requests carried ASID 9.
     - high
     - A reuse under quiesce before the drain cycle requests its selective walk as at any other
       time, and the drain waits for it. Only a reuse in the drain cycle or during the clean
       walk requests none, because the thread then has nothing in flight.
     - built
     - Top-level ``reuse_quiesce_chains`` (seeds 551, 552) and ``reuse_flush_chains`` (seed
       561), which also check at the ports that every request carries ASID 1. The assertions
       ``a_reuse_holds_thread`` and ``a_no_request_in_clean_walk`` of ``chj_iso_ctrl``.
   * - 37
     - Context B trains ITTAGE on a loop of four methods, a start switches to context A, whose
       jals leave the path bits of one point in B's loop, and a start returns to B. B's first
       indirect prediction follows whatever A chose, because the histories crossed both
       context changes.
     - high
     - A context change clears the thread's histories, the whole buffer included, so that no bit
       of the old context reaches a fold later. The FTQ presents the clear with the repair.
     - built
     - Top-level ``hist_tenant_start_single`` (seeds 551, 552), ``hist_tenant_start_shared``
       (553), ``hist_tenant_change_single`` (561), ``hist_tenant_change_shared`` (562),
       ``hist_fold_leak_single`` (581) and ``hist_fold_leak_shared`` (582). ``make test-hist``
       test ``clear`` and the proof ``hist.sby``.
   * - 38
     - A block stays unretired while 256 context-ID reuses, each restarting the thread's walk,
       step the 8-bit epoch back to the block's value. Its stale update then trains an entry that
       the new ASID sees.
     - high
     - The epoch steps only at the first queue clear after the walker was idle. A restart
       clears the queue again but keeps the epoch, because the thread has predicted nothing
       since the first request.
     - built
     - Top-level ``reuse_restart_epoch`` (seed 571) and the assertions ``a_epoch_once_per_walk``
       and ``a_walk_stepped_epoch`` of ``chj_iso_ctrl``.
   * - 39
     - Partitioned mode, a thread takes the first cycle of a two-cycle write slot, and ``rst_n``
       is low for the next cycle only. ``a_part_second_after_two`` still expected the second
       cycle and fired after the reset.
     - low
     - The assertion, and ``a_second_pending_bounded`` of the same form, require ``rst_n`` in
       every cycle of their window. The design was right.
     - built
     - Top-level ``reset_write_slot`` (seeds 611, 618) and ``reset_power_up`` (seeds 621 to 626).
   * - 40
     - Review of rows 36 to 38. A thread in context {S, 0} with a full map takes a new ASID
       whose reuse gives context ID 0 again. The redirect was no context change, so the new
       ASID predicted from the old one's histories.
     - high
     - An execute mispredict or start whose ASID misses the thread's map is a context change.
     - built
     - The assertion ``a_map_miss_changes_context`` of ``chj_iso_ctrl``, the model's self-test
       of a reuse of the current context ID (``make test-model``) and top-level
       ``hist_mark_map_miss`` (seed 590). The reuse walk removes every entry of the old ASID, so
       the test shows the history at the ports through what the new ASID trains after the
       switch.
   * - 41
     - Review of rows 36 to 38. Blocks e and g of context X are in flight, a mispredict at g
       switches to Y, and a replay at e must carry X. The replay set the thread's context to X
       while the thread predicted Y's path, and a replay that changed the context kept blocks
       of the old context in s0 to s2.
     - high
     - A replay never changes the context. It neither looks up nor changes the ASID map, and its
       privilege and ASID fields are ignored, because its blocks keep the contexts that they were
       predicted in.
     - built
     - The assertions ``a_replay_keeps_context`` and ``a_replay_keeps_ctx_r`` of
       ``chj_iso_ctrl`` in every top-level test that replays, the model's self-tests of a
       replay with another ASID (``make test-model``), and top-level
       ``hist_mark_replay_single`` (seed 598) and ``hist_mark_replay_shared`` (599), which also
       replay a marked block.
   * - 42
     - Review of rows 36 to 38. Blocks of context X are in flight when a mispredict clears the
       histories for Y, and a later mispredict at an older X block in context X restores a
       checkpoint whose buffer bits the clear removed. Y's bits then leave the windows into X's
       folds.
     - medium
     - At every clear the FTQ sets a clear mark on the thread's blocks, and a mispredict at a
       marked block clears instead of restoring. The mark is read in the repair cycle, so a
       mispredict accepted in the cycle of a clear finds the marks that the clear set.
     - built
     - Top-level ``hist_tenant_older_single`` (seed 571), ``hist_tenant_older_shared`` (572),
       ``hist_mark_cycle_single``, ``hist_mark_cycle_shared`` and ``hist_mark_cycle_part`` (591
       to 593), ``hist_mark_rewrite_single`` and ``hist_mark_rewrite_shared`` (594, 595), and
       ``hist_mark_other_shared`` and ``hist_mark_other_part`` (596, 597), ``make test-ftq``
       test ``repair``, the proof ``ftq.sby:step_marks`` and the assertion
       ``a_restore_after_clear`` of ``chj_ftq``.
   * - 43
     - Review of rows 36 to 42. After a younger execute mispredict switched the thread from X
       to Y, a predecode mispredict at an older X block squashes Y's path but leaves the
       thread's context at Y while it predicts X's code again.
     - medium
     - None in the block. The histories are cleared, because the block is marked. The interface
       requires an execute redirect whenever the privilege or ASID changes, which here returns
       the thread to X. Until then X's code is predicted and trained in Y's entries.
     - not fixed
     - None. The README lists it as a known issue.
