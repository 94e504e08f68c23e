Chojnice-BPU interface
======================

Chojnice-BPU predicts fetch blocks for a two-thread SMT RV64GC core and sends them to the
instruction cache as fetch requests. The core tells it where the prediction went wrong through
predecode and execute redirects, and it trains from a retire stream of up to two branch records
per cycle. It also watches up to two completed loads per cycle and issues its own pre-computation
loads on a lowest-priority port into the core's load pipeline. You configure it and read its
counters through a 32-bit APB slave.

The block has one clock, ``clk`` (about 400 MHz), and one synchronous active-low reset,
``rst_n``. The APB slave uses the same clock and reset, so there is no reset of one part alone.
Every input is sampled at the rising edge of ``clk``.

The redirect, retire and snoop ports pass through one register stage before any logic looks at
them. Such an input presented in cycle c acts in cycle c+1, and every rule below that names the
cycle of a redirect, a retire record or a snoop means the cycle in which it acts. The other inputs
act in the cycle in which they are presented, except the stall hints and the pre-computation
responses, whose own rules give their cycles.

Addresses and encodings
-----------------------

Instruction addresses are Sv39 virtual addresses given as halfword addresses ``VA[38:1]``
(type ``pc_t``, 38 bits). The 32-byte fetch window of a PC is ``pc[37:4]`` and its slot is
``pc[3:0]``, the halfword offset of the instruction's first halfword in the window. A branch
belongs to the block that holds its first halfword.

======================  =====  =======================================================================
Type                    Width  Values
======================  =====  =======================================================================
``br_type_e``           3      0 none, 1 conditional, 2 jal (no link), 3 jalr (no link), 4 call, 5 return, 6 indirect call
``redir_kind_e``        2      0 mispredict, 1 replay, 2 start, 3 is taken as mispredict
``priv_t``              2      0 user, 1 supervisor, 3 machine
``mode_e``              2      0 single thread, 1 shared, 2 partitioned
``pcl_status_e``        1      0 data, 1 no translation
``flush_kind_e``        3      0 none, 1 all, 2 thread, 3 thread and privilege, 4 thread and ASID
======================  =====  =======================================================================

A call is a ``jal`` with ``rd`` in {x1, x5}. A return is a ``jalr`` with ``rd`` = x0 and ``rs1``
in {x1, x5}. An indirect call is a ``jalr`` with ``rd`` in {x1, x5}. Every other ``jal`` is type
2 and every other ``jalr`` is type 3. Types 2 to 6 are the unconditional types.

Each thread numbers its blocks with a 16-bit fetch sequence number (FSN). FSN arithmetic is
modulo 2^16. For a thread whose oldest unretired block is ``h`` and whose next FSN to assign is
``t``, a block ``f`` is in flight when ``(f - h) mod 2^16 < (t - h) mod 2^16``. Within a thread,
one in-flight position (FSN, slot) is older than another when its FSN comes first in that
order, or the FSNs are equal and its slot is lower.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

=========  =====  ====  ========================================================
Port       Dir    Bits  Meaning
=========  =====  ====  ========================================================
``clk``    in     1     Core clock
``rst_n``  in     1     Synchronous reset, active low
=========  =====  ====  ========================================================

Fetch request
~~~~~~~~~~~~~

=====================  =====  ====  ==============================================================================
Port                   Dir    Bits  Meaning
=====================  =====  ====  ==============================================================================
``o_fetch_valid``      out    1     A fetch request is presented
``i_fetch_ready``      in     1     The instruction cache accepts the request in this cycle
``o_fetch_tid``        out    1     Thread
``o_fetch_fsn``        out    16    FSN of the block
``o_fetch_pc``         out    38    First halfword to fetch
``o_fetch_len``        out    5     Number of halfwords to fetch from ``o_fetch_pc`` (1 to 17)
``o_fetch_taken``      out    1     The block ends in a branch predicted taken
``o_fetch_end_slot``   out    4     Slot of the last instruction of the block, 15 for a fall-through block
``o_fetch_end_type``   out    3     Branch type of the last instruction, none for a fall-through block
``o_fetch_next_pc``    out    38    Predicted PC of the thread's next block
``i_icache_stall``     in     2     Per thread, the instruction cache is stalled for that thread (miss pending)
=====================  =====  ====  ==============================================================================

Predecode redirect
~~~~~~~~~~~~~~~~~~

=========================  =====  ====  ================================================================
Port                       Dir    Bits  Meaning
=========================  =====  ====  ================================================================
``i_pd_redirect_valid``    in     1     A predecode redirect is presented (always of kind mispredict)
``i_pd_redirect_tid``      in     1     Thread
``i_pd_redirect_fsn``      in     16    FSN of the block that holds the redirecting instruction
``i_pd_redirect_slot``     in     4     Slot of the redirecting instruction
``i_pd_redirect_type``     in     3     Its branch type (none when it is not a branch)
``i_pd_redirect_rvc``      in     1     It is a 2-byte instruction
``i_pd_redirect_taken``    in     1     It transfers control
``i_pd_redirect_pc``       in     38    PC where the thread continues
=========================  =====  ====  ================================================================

Execute redirect
~~~~~~~~~~~~~~~~

=========================  =====  ====  =====================================================================
Port                       Dir    Bits  Meaning
=========================  =====  ====  =====================================================================
``i_ex_redirect_valid``    in     1     An execute redirect is presented
``i_ex_redirect_kind``     in     2     Mispredict, replay or start
``i_ex_redirect_tid``      in     1     Thread
``i_ex_redirect_fsn``      in     16    FSN of the block (ignored for start)
``i_ex_redirect_slot``     in     4     Slot of the redirecting instruction, or the first slot to fetch again for replay (ignored for start)
``i_ex_redirect_type``     in     3     Branch type of the instruction (mispredict only)
``i_ex_redirect_rvc``      in     1     It is a 2-byte instruction (mispredict only)
``i_ex_redirect_taken``    in     1     It transfers control (mispredict only)
``i_ex_redirect_pc``       in     38    PC where the thread continues (mispredict and start)
``i_ex_redirect_priv``     in     2     Privilege level of the new path
``i_ex_redirect_asid``     in     16    ASID of the new path
=========================  =====  ====  =====================================================================

Retire
~~~~~~

Each retire field is an array of two lanes. Lane 0 is older than lane 1.

=========================  =====  ======  =====================================================================
Port                       Dir    Bits    Meaning
=========================  =====  ======  =====================================================================
``i_retire_valid``         in     2x1     A record is presented in the lane
``i_retire_tid``           in     2x1     Thread
``i_retire_fsn``           in     2x16    FSN of the instruction's block
``i_retire_slot``          in     2x4     Slot of the instruction
``i_retire_type``          in     2x3     Branch type, none for a block-end record of a non-branch instruction
``i_retire_rvc``           in     2x1     It is a 2-byte instruction
``i_retire_taken``         in     2x1     It transferred control
``i_retire_target``        in     2x38    Its branch target (also for a conditional branch that was not taken)
``i_retire_block_end``     in     2x1     It is the last instruction of its block
=========================  =====  ======  =====================================================================

Load snoop
~~~~~~~~~~

=====================  =====  ======  ========================================================================
Port                   Dir    Bits    Meaning
=====================  =====  ======  ========================================================================
``i_snoop_valid``      in     2x1     A completed load is presented in the lane
``i_snoop_tid``        in     2x1     Thread
``i_snoop_fsn``        in     2x16    FSN of the load's block
``i_snoop_pc``         in     2x38    PC of the load
``i_snoop_addr``       in     2x64    Effective address
``i_snoop_imm``        in     2x12    Immediate offset of the load, so that the base register value is ``addr - sext(imm)``
``i_snoop_size``       in     2x2     Access size as log2 of the bytes (3 is a doubleword)
``i_snoop_value``      in     2x64    Value written to the destination register
=====================  =====  ======  ========================================================================

Pre-computation load
~~~~~~~~~~~~~~~~~~~~

======================  =====  ====  ===========================================================================
Port                    Dir    Bits  Meaning
======================  =====  ====  ===========================================================================
``o_pcl_req_valid``     out    1     A pre-computation load request is presented
``i_pcl_req_ready``     in     1     The load pipeline accepts the request in this cycle
``o_pcl_req_tag``       out    4     Tag returned with the response
``o_pcl_req_tid``       out    1     Thread of the chain
``o_pcl_req_priv``      out    2     Privilege level to translate in
``o_pcl_req_asid``      out    16    ASID to translate in
``o_pcl_req_addr``      out    61    Doubleword virtual address ``VA[63:3]``
``i_pcl_rsp_valid``     in     1     A response is presented
``i_pcl_rsp_tag``       in     4     Tag of the request it answers
``i_pcl_rsp_status``    in     1     Data or no translation
``i_pcl_rsp_data``      in     64    The doubleword, little endian (valid with status data)
======================  =====  ====  ===========================================================================

APB slave
~~~~~~~~~

===============  =====  ====  ===========================================================================================
Port             Dir    Bits  Meaning
===============  =====  ====  ===========================================================================================
``i_psel``       in     1     PSEL
``i_penable``    in     1     PENABLE
``i_pwrite``     in     1     PWRITE
``i_paddr``      in     12    PADDR, byte offset into the register map
``i_pwdata``     in     32    PWDATA
``i_pstrb``      in     4     PSTRB, byte write strobes
``o_prdata``     out    32    PRDATA, from a flop, read data in the completing cycle of a read and 0 otherwise
``o_pready``     out    1     PREADY, from a flop, high only in the completing cycle of an access
``o_pslverr``    out    1     PSLVERR, from a flop, valid in the completing cycle of an access
===============  =====  ====  ===========================================================================================

Port contracts
--------------

Fetch requests
~~~~~~~~~~~~~~

A request is transferred in a cycle with ``o_fetch_valid`` and ``i_fetch_ready`` both high. Once
presented, a request stays unchanged until it is transferred, unless a redirect accepted in the
previous cycle squashes it, or a replay accepted in the previous cycle lies at its block or at an
older block of its thread. In that case ``o_fetch_valid`` falls, or a block of the other thread
is presented. A redirect that you present in cycle c is accepted in c+1, so such a request can
still be transferred in c and in c+1. Such a transfer counts. Of the requests of that thread that
you accept in c or c+1, you must drop those that the redirect squashes or replays and keep every
other, because the block does not send it again.

While ``o_fetch_valid`` is low, the request fields carry no request, but they are never
unknown. The port has two output stages. In partitioned mode a cycle shows the stage of its thread
(stage 0 for thread 0), and in the other modes every cycle shows stage 0. While ``o_fetch_valid``
is low, the fields repeat the last request shown from the stage of the cycle, and they are zero
until that stage has shown a request after reset. A mode change keeps both stages, so after a
change to partitioned mode an idle cycle of thread 0 can repeat a request of thread 1.

The request asks for ``o_fetch_len`` halfwords from ``o_fetch_pc``. For a block that ends in a
branch, the length covers the branch with its full size. For a block whose end type is none, the
length covers two halfwords from the end slot, so a fall-through block (end slot 15) always
includes the first halfword past the window. The core uses that halfword only to complete a 4-byte
instruction that starts in the last halfword of the window. It then skips that halfword at the
start of the next block, which starts at slot 0 of the next window. A branch whose 4-byte encoding
starts in the last halfword ends its block there, and its request also reaches one halfword past
the window. The length in halfwords is ``end_slot - start_slot + 2`` for end type none or a 4-byte
branch, and ``end_slot - start_slot + 1`` for a 2-byte branch.

A block that starts at the skipped halfword and ends at slot 0 holds no instruction. Unless its
next PC already names the next instruction, you send a predecode redirect at (f, 0) with type
none, not taken, and the PC of that instruction. You retire such a block with one block-end
record of type none at slot 0.

The first block sent after a replay redirect at (f, k) starts at slot k of block f's window, and
its length shrinks to match. A block truncated by a mispredict redirect is sent again after a
later replay with the truncated end. While a replay of a thread is pending, that is accepted and
its block not yet chosen for sending, a second replay of the thread at the same or a younger
position leaves the pending one in force, because you discarded everything from the older
position. A mispredict at (f, k) while a replay of the thread at (f, k') with k' above k is
pending cancels the replay, and block f is not sent again, because you already hold f up to k'.
The thread's next request is then block f+1. The architecture document gives the cycle rules
under FTQ redirects.

``i_icache_stall`` never stops a transfer and never withdraws a presented request. The block
registers it, so a hint that you present in cycle c acts in cycle c+1 and no other cycle. In c+1
a thread whose hint was 1 gets no cache slot, so no new block of that thread is presented in c+2,
in every mode and also when the other thread is idle. In a contested prediction slot of c+1 it
loses to a thread whose hint was 0, unless the minimum-share rule decides the contest. The
register is 0 in the first cycle after reset, so a hint presented while ``rst_n`` is low has no
effect.

In partitioned mode each thread has its own request, and the port shows thread 0's request in
even cycles and thread 1's in odd cycles (cycle 0 is the first cycle after reset). A request of a
thread is transferred only in that thread's cycles, and once presented it is presented unchanged
in every later cycle of its thread until transferred or squashed. The other thread's request, or
nothing, is shown in between, and ``o_fetch_valid`` follows the thread of the cycle.

Redirects
~~~~~~~~~

Redirects have no backpressure. A redirect is presented for one cycle and is accepted or dropped
in the next cycle, the cycle in which it acts. A thread predicts nothing until an execute
redirect of kind start gives it a PC and a context, and you must send an execute redirect (start
or mispredict) whenever a thread's privilege level or ASID changes.

=============  ===============================================================================================
Kind           Effect when accepted at (thread T, FSN f, slot k)
=============  ===============================================================================================
mispredict     The instruction at slot k of block f is the last correct one. Block f is truncated after k, every younger block of T is squashed, and T continues at the new PC with FSN f+1
replay         Blocks f and younger stay in the queue and are sent again to the instruction cache, f from slot k. Nothing is predicted again, and T's prediction path, context, histories and return stack are untouched
start          Every in-flight block of T is squashed. T continues at the new PC, and its next block takes the FSN of the oldest squashed block (or the counter's value when nothing was in flight)
=============  ===============================================================================================

You present a mispredict or replay redirect only at a block of which you kept a transfer. A
mispredict or replay redirect is accepted only when f is in flight for T and k lies between the
block's start slot and its end slot, after any earlier truncation. A start redirect is never
checked. It is accepted in any state, also during the initialization walk, a quiesce, a flush or
with an empty queue. An accepted execute mispredict or start sets the thread's privilege and
ASID from its fields. A replay and a predecode redirect never change the thread's context, and
the privilege and ASID fields of a replay are ignored, because the replayed blocks keep the
contexts that they were predicted in.

Retire records
~~~~~~~~~~~~~~

Retire has no backpressure. Records of one thread arrive in program order, and within a cycle
lane 0 is older than lane 1. The core sends one record for every retired control-transfer
instruction (types 1 to 6) and marks the last instruction of every retired block with
``i_retire_block_end``. When that last instruction is not a branch, its record has type none. A
block without a branch therefore produces exactly one record, of type none, at the slot of its
last instruction. The block-end record's slot is the slot of the block's last retired
instruction (slot 0 for a block that holds no instruction), and a block is freed by its block-end
record.

A block is retired only after it was fetched. You present a block-end record of block f only after
a request of f was transferred in an earlier cycle, and only in a cycle in which the block has
nothing more of f to send. It has more to send while a request of f is presented, and from the
cycle in which a replay at f or at an older block of the thread acts until f is presented again, or
until a mispredict below a pending replay of f means that f is not sent again. A transfer that you
drop (see fetch requests) does not count. Note that this rule names the cycle in which you present
the record, not the one in which it acts. The block does not detect a record that breaks the rule.
Such a record can free a block whose request is still presented, and after the FSN wraps, that
request carries the FSN of a new block in flight.

Snooped loads
~~~~~~~~~~~~~

Snoops have no backpressure. The core snoops every completed load of either thread, at most two
per cycle, with the FSN of the load's block. Lane 0 is taken before lane 1 in the same cycle. A
load that is squashed, because it lies in a block younger than f or after slot k in block f of a
mispredict redirect at (f, k), or at or after (f, k) for a replay, or in any in-flight block of a
start redirect, is never snooped after the cycle in which that redirect is presented. The load's
slot is ``i_snoop_pc[3:0]``.

A snoop is used only when its FSN is in flight at the start of the cycle in which it acts. It is then handled over three cycles, and a redirect of its thread accepted in any of
them drops it as the architecture document states. A start or a context change drops every
snoop of the thread in those cycles. Only doubleword loads (``i_snoop_size`` = 3) train or launch
anything, and only an 8-byte aligned one can be a consumer. A snoop changes nothing that you can
see at the ports except pre-computation requests and counters.

Pre-computation requests
~~~~~~~~~~~~~~~~~~~~~~~~

A request is transferred in a cycle with ``o_pcl_req_valid`` and ``i_pcl_req_ready`` both high. In
every cycle the block presents the oldest request waiting in its two per-thread queues (ties to
thread 0). A request that was not transferred stays presented until it is transferred, except
that it is withdrawn in the cycle after a redirect aborts its chain. Then the next oldest request,
if any, is presented. In partitioned mode the port presents the oldest request of thread 0's
queue in even cycles and of thread 1's queue in odd cycles, and a request is transferred only in
its thread's cycles. While ``rst_n`` is high and ``o_pcl_req_valid`` is low, the request
fields are zero.

Each tag from 0 to 7 is the index of one chain, and tags 8 to 15 are never sent. A tag is
outstanding from the cycle after its transfer until its response, so the block never sends a tag
that is outstanding. A request transferred in the cycle in which a redirect aborts its chain is
still outstanding, and its response is discarded.

The load pipeline must keep these rules:

* It translates the request in the privilege level and ASID that the request carries, never in
  the thread's current context.
* It never walks page tables, never faults and never traps for a pre-computation load.
* It answers "no translation" on a TLB miss or a permission failure.
* It answers "no translation", without making any access, for every address outside ordinary
  idempotent main memory (device and I/O regions, and any region where a read has a side
  effect). This holds also when address translation is off, for example in machine mode.
* It answers every accepted request exactly once, with the request's tag, in any order and in a
  cycle after the transfer, at most one response per cycle.
* It answers a request accepted before a reset of the block while ``rst_n`` is low, during the
  initialization walk, or never.

The block has no backpressure on responses. A response in cycle r is handled in r+1. Its tag must
be outstanding in r, which means its request was transferred before r and no response for that
tag arrived since. Otherwise the response is dropped in r+1, sets ``ERR.pcl_tag`` and counts
``pcl_rsp_dropped`` in r+1. The count goes to thread 0, or in partitioned mode (the mode of r+1)
to the thread named by tag bit 2, also for tags 8 to 15. A response arriving in the cycle of its
own transfer is such a case. "No translation" ends the chain without a result. Data that is not a
valid Sv39 target (bits 63 to 38 not all equal) is accepted, but when it is the jalr target that
completes the chain, the chain ends without a result. The first request of a new chain
can be presented two cycles after its launch, and the next request of a chain two cycles after
the response it depends on.

APB accesses
~~~~~~~~~~~~

Every access takes exactly one wait state. Call a cycle with ``rst_n``, ``i_psel`` and
``i_penable`` high an access cycle. An access cycle a is the first cycle of an access unless the
cycle before it was itself a first cycle. In the first cycle ``o_pready`` is 0, and the slave
decides the whole access from the inputs and the register state of cycle a:

* A read captures the value that the register shows in cycle a. A counter then includes the
  events up to cycle a-1, and STATUS shows the state of cycle a.
* A write takes effect at the end of cycle a, so the register shows the new value from a+1.
* PSLVERR is decided from the state of cycle a (for example ``STATUS.quiesce`` for a CTRL
  write).

In cycle a+1 ``o_pready`` is 1, and ``o_prdata`` and ``o_pslverr`` come from flops loaded at the
end of a, so the transfer completes. The slave does not look at its inputs in a+1, which the APB
protocol holds stable. It raises ``o_pready`` in a+1 whatever ``i_psel`` and ``i_penable`` are
then, and an access cycle right after a+1 is the first cycle of a new access. A transfer
therefore takes at least three cycles (setup, first and second access cycle), and the next
setup phase can follow a+1 directly.

``o_prdata`` carries the read data in cycle a+1 of a read and is 0 in every other cycle, on
writes and on errors. ``o_pslverr`` is high only in cycle a+1 of an access to an offset that is
not in the register map, a write to a read-only register (any counter address included), or a
refused write listed with the registers. ``o_pready`` is 0 in every cycle other than a+1. An
offset that is not a multiple of 4 is not in the map. A refused write changes nothing. Partial
strobes write only the strobed bytes of a read-write register, so a write to ERR or CNT_CTRL
acts only when byte 0 is strobed.

The rules that name the cycle of a register write use its first access cycle a. A CTRL write that
starts a mode change sets ``STATUS.quiesce`` and ``STATUS.mode_pending`` from a+1, a CNT_CTRL clear
in cycle a wins over the events of cycle a, and a freeze in cycle a lets the events of a count and
holds the counters from a+1. A write of ``freeze`` = 0 in cycle a, while it is 1, drops the events
of a, and events count again from a+1. An ERR write-one-to-clear in cycle a loses to a new error of
cycle a.

When ``rst_n`` is low in cycle a+1, the three outputs are 0 in that cycle and the access never
completes. The reset clears whatever its write did. The first access cycle after reset, in cycle
0 at the earliest, is always a first cycle.

Requests that meet
------------------

The table gives the outcome wherever two requests meet in one cycle or on one resource. A
request that is not listed acts alone.

==============================================================  =====================================================================================================
Requests                                                        Outcome
==============================================================  =====================================================================================================
Predecode and execute redirect of one thread                    Each is range-checked alone first, and one out of range is dropped with its error. A start always wins over the other. Of two in-range redirects the one at the older (FSN, slot) wins, ties to execute, and the loser is ignored without an error and counts no event
Redirects of different threads                                  Both are applied
Retire and redirect of one thread                               The retire records are applied first. A redirect at a block freed in the same cycle is out of range
Start redirect and a block-end record of the same thread        The record frees its block first, then the start squashes the remaining blocks and the next FSN is the new head
Two retire records of one thread                                Lane 0 is applied first, and lane 1 is checked against the state after lane 0
Redirect and a fetch transfer of a squashed block               The transfer counts and the core drops it (see fetch requests)
Redirect and a snoop that it squashes                           The snoop is dropped in the cycle of the redirect, also when the snoop acted first one or two cycles before. What the snoop did in earlier cycles stays done
Redirect and a pre-computation response for an aborted chain    The response frees its tag and its data is discarded. An abort in the cycle that handles the response wins over its completion
Redirect and a pre-computation request of the aborted chain     A transfer in the cycle of the redirect counts, and the response is discarded. Otherwise the request is withdrawn from the next cycle
Pre-computation response in the cycle of its own transfer       The tag is not yet outstanding, so the response is dropped with ``pcl_tag``
Two snoops that learn or launch in one cycle                    Lane 0 is applied first. Lane 1 sees lane 0's window insert and stride update, and lane 0's chains take the lower free entries. Every learning request is filtered and pushed in the next cycle, and a lane 1 request whose producer is lane 0's load is filtered with that load's launch data
Chain read-ahead and learning on the shared port                Learning goes first when a thread's learning queue holds 4 or more requests and no selective walk of that thread is pending or running, and otherwise read-ahead goes first, lowest chain index. Learning alternates between threads when both queues hold a request. In partitioned mode only the owner of the cycle counts and is served. The port is granted on the state at the start of a cycle, and a chain acts on its read at the end of the next cycle. Launch reads have a port of their own per snoop lane
Response completion and a chain waiting to complete             The response completes first, and the waiting chain completes in a later cycle, lowest index first
Completion and a PBT confidence update of one entry             Both apply when the entry keeps its jalr and context. When the completion resets the entry for another jalr or context, the reset wins
Completion and a redirect invalidation of one PBT result        The invalidation applies to the old result and the completion writes after it
POT allocation and an s2 push or a squash drop of one entry     The allocation wins and the entry starts with no instances
Wait squash and a redirect of the thread in one cycle           The redirect wins and nothing waits. A redirect during a wait ends it
CTRL write that clears pce_en with chains in flight             Running chains run to their end and write their results. Nothing is launched or used from the next cycle on
Training write and prediction read of one table                 They never meet. A cycle that writes a predictor RAM predicts no block, and a write in cycle c is visible to a read in c+1
L0 write and L0 lookup                                          A lookup in cycle c sees the entry as it was before the write of cycle c
POT update and the check of a later block                       The check of a block sees the POT after the updates of every earlier block of its thread and of the O instances earlier in the same block
Override and redirect of one thread in one cycle                The redirect wins
Redirect and the cache-slot choice of a block it squashes       The choice is cancelled and the redirect's pointer update wins
Mispredict at (f, k) and the cache-slot choice of block f       Block f is presented with the end it had at the start of the cycle, because the choice ignores the redirects of its cycle. Later sends of f, after a replay, carry the truncated end. A block f that is already presented keeps its payload until it is transferred or withdrawn
Mispredict at (f, k), pending replay at (f, k'), k' above k     The replay is cancelled and f is not sent again. A choice of f in the same cycle is cancelled and nothing is presented in the next cycle. A block f that is already presented keeps its payload, all of which lies after k
Replay and a pending replay of one thread at an older position  The pending replay stays. The new replay is accepted and counted but changes neither the issue pointer nor the pending replay
CTRL write that changes mode_req while ``STATUS.quiesce`` is 1  PSLVERR, nothing written
CTRL write that starts a change during a selective walk         Accepted. The drain waits until every selective walk has ended
FLUSH write during a mode change or a FLUSH kind 1              PSLVERR, nothing done
FLUSH kind 2 to 4 during a walk of the same thread              PSLVERR, nothing done
FLUSH kind 2 to 4 during a walk of the other thread             Accepted. The two walks run at the same time, each in its own thread's slots
FLUSH kind 1 during a selective walk                            Accepted. The drain waits for the selective walk
Context-ID reuse during a selective walk of the same thread     The walk restarts as a walk of the whole thread, three cycles after the redirect
Context-ID reuse in the drain cycle or during a clean walk      No walk of its own. The clean walk covers it
FLUSH kind 4 and a reusing redirect of one thread in one cycle  One walk of the whole thread
Redirect of a thread whose walk is pending or running           Applied as usual (FTQ, context, history and return-stack repair). A repair push after the walk's flop clear stays
Retire record of a thread whose walk is pending or running      Applied to the FTQ, trains nothing. A retired call writes an invalid committed return-stack entry
CTRL write that starts a mode change during the reset walk      Quiesce and mode_pending are set from the next cycle, and the drain check and the mode-change walk wait until the reset walk has ended
Counter clear and an event in the same cycle                    The clear wins, so the counter reads 0 in the next cycle
Counter freeze and an event in the same cycle                   The event counts, and the counters hold from the next cycle on
ERR write-one-to-clear and a new error of the same cause        The new error wins and the flag stays set
==============================================================  =====================================================================================================

Reset and the first cycles
--------------------------

One rising edge of ``clk`` with ``rst_n`` low resets the block. While ``rst_n`` is low, no port
accepts anything. ``o_fetch_valid``, ``o_pcl_req_valid``, ``o_pready``, ``o_pslverr`` and
``o_prdata`` are 0, and every other input is ignored. Requests transferred before a reset are
forgotten, so a response to one of them that arrives after the reset is handled as a response with
a tag that is not outstanding. Every control register is reset, and the RAM contents are never
trusted.

Call the first cycle with ``rst_n`` high cycle 0. The block then runs a clean walk in cycles 0 to
2047 that writes every row of every predictor RAM clean. The status register shows ``walk_busy`` =
1 and ``init_done`` = 0 during those cycles and ``init_done`` = 1 from cycle 2048.

=================================  ==========================================================================================
Access in cycle 0 and later        Outcome
=================================  ==========================================================================================
APB read or write                  Completes with one wait state, exactly as later (first access cycle 0 at the earliest, registers read their reset values)
Start redirect                     Accepted. It sets the thread's PC and context
Mispredict or replay redirect      Nothing is in flight, so it is dropped with ``redirect_range``
Retire record                      Nothing is in flight, so it is dropped with ``retire_range``
Snoop                              Nothing is in flight, so it is dropped and counts ``snoops_dropped``
Pre-computation response           No tag is outstanding, so it is dropped with ``pcl_tag`` and counts ``pcl_rsp_dropped``
``i_fetch_ready``, stall hints     No effect, because no request is presented
=================================  ==========================================================================================

The first prediction slot can be granted in cycle 2048. A thread started by a start redirect
presented in any cycle up to 2045 predicts its first block in cycle 2048, and that block is
presented on the fetch port from cycle 2052. A start redirect presented in cycle 2046 delays that
by one cycle. A redirect, retire record or snoop presented while ``rst_n`` is low is discarded,
because the reset clears the input registers.

Errors
------

Every error drops the offending input and changes nothing else. Error flags are sticky in the ERR
register until you clear them.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Action
   * - Mispredict or replay redirect for an FSN not in flight or a slot outside the block
     - Dropped, ``redirect_range`` flag, ``errors`` event
   * - Retire record for an FSN not in flight
     - Dropped, ``retire_range`` flag, ``errors`` event
   * - Retire record in flight but not for the head block, or with a slot not above the previous
       accepted record of its block
     - Dropped, ``retire_order`` flag, ``errors`` event
   * - A redirect, retire record or snoop of thread 1 in single-thread mode
     - Dropped, ``inputs_dropped`` event on thread 1
   * - Training update with its thread's update queue full
     - Dropped, ``update_drop`` flag, ``updates_dropped`` event
   * - Pre-computation response with a tag that is not outstanding in its cycle, a tag of 8 or
       more included
     - Dropped in the next cycle, ``pcl_tag`` flag, ``pcl_rsp_dropped`` event on thread 0 (in
       partitioned mode on the thread of tag bit 2), no ``errors`` event
   * - Pre-computation response "no translation"
     - The chain ends without a result, ``chain_no_trans`` event, unless the chain was aborted
   * - Snoop for an FSN not in flight at the start of its cycle
     - Dropped, ``snoops_dropped`` event (none while a selective walk of its thread is pending
       or running), no error flag
   * - APB access to an unmapped offset, or write to a read-only register or a counter
     - PSLVERR, no effect
   * - CTRL write that changes ``mode_req`` while ``STATUS.quiesce`` is 1, or sets it to 3
     - PSLVERR, no effect
   * - FLUSH write of kind 0 or 5 to 7, any FLUSH write while ``STATUS.quiesce`` is 1, kind 2 to
       4 during the reset walk, for thread 1 in single-thread mode or for a thread whose
       selective walk is pending or running, kind 3 with privilege 2
     - PSLVERR, no effect

Don't-care unit outputs
-----------------------

The units of ``rtl/core`` pass records to each other, and most fields of a record mean something
only while the record is there. The table below lists every unit output field that is don't-care
while its qualifier is 0. Its qualifier is a valid bit of the same port, struct or group of ports,
a write enable, or, for RAM read data, the valid bit of the read request issued in the previous
cycle (cycle "previous"), or a combination of such bits. The gate-level replay (``make gls``) reads
the table, so keep its form: one row per line, fields and qualifiers as literals, and the cycle
"same" or "previous".

A field starts at the port of its row, and a qualifier names its port. ``[*]`` stands for every
element of an array, and the n-th ``[*]`` of a qualifier takes the index of the n-th ``[*]`` of its
field. A qualifier of several bits, or several qualifiers joined by "or", is asserted when any of
its bits is 1. Terms joined by "and" are asserted when every bit of each term is 1, or every bit is
0 where the term is preceded by "not", and an "and" qualifier holds no "or". A field is don't-care in a cycle in which its qualifier is 0, and also in a
cycle in which its qualifier is itself don't-care by another row. A qualifier bit is never unknown.

Every other output bit of a unit must be known in every cycle after reset, and so must a listed
field while its qualifier is asserted. This includes the fields of the top-level ports whose idle
value is given above. The fetch request fields are zero or repeat the last request while
``o_fetch_valid`` is low, and the pre-computation request fields are zero while
``o_pcl_req_valid`` is low.

=================  ========================  ==================================================  ==========================================================  ========
Unit               Port                      Field                                               Qualifier                                                   Cycle
=================  ========================  ==================================================  ==========================================================  ========
``chj_btb``        ``o_resp``                all bits                                            ``i_req.valid``                                             previous
``chj_btb``        ``o_resp``                ``hits[*].way``, ``hits[*].slot``, ``hits[*].rvc``  ``o_resp.hits[*].valid``                                    same
``chj_btb``        ``o_resp``                ``hits[*].br_type``, ``hits[*].target``             ``o_resp.hits[*].valid``                                    same
``chj_btb``        ``o_resp``                ``ways[*].slot``, ``ways[*].rvc``                   ``o_resp.ways[*].valid``                                    same
``chj_btb``        ``o_resp``                ``ways[*].br_type``                                 ``o_resp.ways[*].valid``                                    same
``chj_btb``        ``o_resp``                ``jalr_slot``                                       ``o_resp.jalr_valid``                                       same
``chj_tage``       ``o_bim_resp``            all bits                                            ``i_req.valid``                                             previous
``chj_tage``       ``o_bim_resp``            ``row.ctx``, ``row.ctr``                            ``o_bim_resp.row.valid``                                    same
``chj_tage``       ``o_tage_resp``           all bits                                            ``i_req.valid``                                             previous
``chj_tage``       ``o_tage_resp``           ``meta.slot[*].provider``                           ``o_tage_resp.meta.slot[*].provider_valid``                 same
``chj_tage``       ``o_tage_resp``           ``meta.slot[*].provider_ctr``                       ``o_tage_resp.meta.slot[*].provider_valid``                 same
``chj_tage``       ``o_tage_resp``           ``meta.slot[*].provider_u``                         ``o_tage_resp.meta.slot[*].provider_valid``                 same
``chj_tage``       ``o_tage_rdata``          ``[*]``                                             ``i_tage_rd.re[*]``                                         previous
``chj_tage``       ``o_tage_rdata``          ``[*][*].tag``, ``[*][*].ctx``, ``[*][*].ctr``      ``o_tage_rdata[*][*].valid``                                same
``chj_tage``       ``o_tage_rdata``          ``[*][*].u``                                        ``o_tage_rdata[*][*].valid``                                same
``chj_ittage``     ``o_resp``                all bits                                            ``i_req.valid``                                             previous
``chj_ittage``     ``o_resp``                ``target``, ``meta.provider``                       ``o_resp.meta.provider_valid``                              same
``chj_ittage``     ``o_resp``                ``meta.provider_conf``, ``meta.provider_u``         ``o_resp.meta.provider_valid``                              same
``chj_ittage``     ``o_rdata``               all bits                                            ``i_rd.re``                                                 previous
``chj_ittage``     ``o_rdata``               ``[*].tag``, ``[*].ctx``, ``[*].conf``, ``[*].u``   ``o_rdata[*].valid``                                        same
``chj_ftq``        ``o_redirect_pd``         ``tid``, ``kind``, ``src``, ``fsn``, ``slot``       ``o_redirect_pd.valid``                                     same
``chj_ftq``        ``o_redirect_pd``         ``br_type``, ``rvc``, ``taken``, ``new_pc``         ``o_redirect_pd.valid``                                     same
``chj_ftq``        ``o_redirect_pd``         ``ctx_change``, ``ctx``                             ``o_redirect_pd.valid``                                     same
``chj_ftq``        ``o_redirect_ex``         ``tid``, ``kind``, ``src``, ``fsn``, ``slot``       ``o_redirect_ex.valid``                                     same
``chj_ftq``        ``o_redirect_ex``         ``br_type``, ``rvc``, ``taken``, ``new_pc``         ``o_redirect_ex.valid``                                     same
``chj_ftq``        ``o_redirect_ex``         ``ctx_change``, ``ctx``                             ``o_redirect_ex.valid``                                     same
``chj_ftq``        ``o_repair``              ``[*].restore``, ``[*].apply``, ``[*].slot``        ``o_repair[*].valid``                                       same
``chj_ftq``        ``o_repair``              ``[*].br_type``, ``[*].rvc``, ``[*].taken``         ``o_repair[*].valid``                                       same
``chj_ftq``        ``o_repair``              ``[*].new_pc``                                      ``o_repair[*].valid``                                       same
``chj_ftq``        ``o_repair``              ``[*].ckpt``                                        ``o_repair[*].restore``                                     same
``chj_ftq``        ``o_train_rec``           ``[*].rec``, ``[*].meta``, ``[*].start_slot``       ``o_train_rec[*].valid``                                    same
``chj_ftq``        ``o_train_rec``           ``[*].redirected``, ``[*].redirect_slot``           ``o_train_rec[*].valid``                                    same
``chj_ftq``        ``o_train_rec``           ``[*].ras_push``                                    ``o_train_rec[*].valid``                                    same
``chj_ftq``        ``o_snoop_chk``           ``[*].stale``, ``[*].ctx``                          ``o_snoop_chk[*].ok``                                       same
``chj_pred_pipe``  ``o_l0_wr``               ``hit``, ``idx``, ``pc``, ``ctx``, ``pred``         ``o_l0_wr.valid``                                           same
``chj_pred_pipe``  ``o_pred_req``            ``tid``, ``ctx``, ``pc``, ``mode``, ``hist``        ``o_pred_req.valid``                                        same
``chj_pred_pipe``  ``o_hist_s0_tid``         all bits                                            ``o_hist_s0_valid``                                         same
``chj_pred_pipe``  ``o_hist_s0_pred``        all bits                                            ``o_hist_s0_valid``                                         same
``chj_pred_pipe``  ``o_hist_override_tid``   all bits                                            ``o_hist_override_valid``                                   same
``chj_pred_pipe``  ``o_hist_override_ckpt``  all bits                                            ``o_hist_override_valid``                                   same
``chj_pred_pipe``  ``o_hist_override_pred``  all bits                                            ``o_hist_override_valid``                                   same
``chj_pred_pipe``  ``o_ras_tid``             all bits                                            ``o_ras_valid``                                             same
``chj_pred_pipe``  ``o_ras_ctx``             all bits                                            ``o_ras_valid``                                             same
``chj_pred_pipe``  ``o_ras_window``          all bits                                            ``o_ras_valid``                                             same
``chj_pred_pipe``  ``o_ras_pred``            all bits                                            ``o_ras_valid``                                             same
``chj_pred_pipe``  ``o_pce_s1_req``          ``tid``, ``ctx``, ``start_pc``, ``jalr_slot``       ``o_pce_s1_req.valid``                                      same
``chj_pred_pipe``  ``o_pce_s2_push``         ``tid``, ``ctx``, ``fsn``, ``start_pc``             ``o_pce_s2_push.valid``                                     same
``chj_pred_pipe``  ``o_pce_s2_push``         ``end_slot``                                        ``o_pce_s2_push.valid``                                     same
``chj_pred_pipe``  ``o_ftq_wr``              ``tid``, ``req``, ``ckpt``, ``meta``                ``o_ftq_wr.valid``                                          same
``chj_corr``       ``o_s2_targets``          ``[0]``                                             ``o_s2_resp.usable`` and not ``o_s2_resp.lookahead``        same
``chj_corr``       ``o_s2_targets``          ``[1]``                                             ``o_s2_resp.usable`` and ``o_s2_resp.lookahead``            same
``chj_corr``       ``o_s2_resp``             ``target``                                          ``o_s2_resp.usable``                                        same
``chj_train``      ``o_btb_wr``              ``set``                                             ``o_btb_wr.way_we``                                         same
``chj_train``      ``o_btb_wr``              ``data[*]``                                         ``o_btb_wr.way_we[*]``                                      same
``chj_train``      ``o_bim_wr``              ``idx``, ``row``                                    ``o_bim_wr.we``                                             same
``chj_train``      ``o_tage_rd``             ``idx``                                             ``o_tage_rd.re``                                            same
``chj_train``      ``o_tage_wr``             ``idx[*]``                                          ``o_tage_wr.we[0][*]`` or ``o_tage_wr.we[1][*]``            same
``chj_train``      ``o_tage_wr``             ``data[*][*]``                                      ``o_tage_wr.we[*][*]``                                      same
``chj_train``      ``o_use_alt_upd``         ``[*].ctx``, ``[*].up``                             ``o_use_alt_upd[*].valid``                                  same
``chj_train``      ``o_ittage_rd``           ``idx``                                             ``o_ittage_rd.re``                                          same
``chj_train``      ``o_ittage_wr``           ``idx[*]``                                          ``o_ittage_wr.ctrl_we[*]`` or ``o_ittage_wr.target_we[*]``  same
``chj_train``      ``o_ittage_wr``           ``ctrl[*]``                                         ``o_ittage_wr.ctrl_we[*]``                                  same
``chj_train``      ``o_ittage_wr``           ``target``                                          ``o_ittage_wr.target_we``                                   same
``chj_train``      ``o_l2j_rec``             ``[*].tid``, ``[*].ctx``, ``[*].pc``                ``o_l2j_rec[*].valid``                                      same
``chj_train``      ``o_l2j_rec``             ``[*].target``                                      ``o_l2j_rec[*].valid``                                      same
``chj_train``      ``o_conf_upd``            ``[*].idx``, ``[*].tag``, ``[*].ctx``               ``o_conf_upd[*].valid``                                     same
``chj_train``      ``o_conf_upd``            ``[*].correct``                                     ``o_conf_upd[*].valid``                                     same
``chj_l0_btb``     ``o_resp``                ``[*].idx``, ``[*].pred``                           ``o_resp[*].hit``                                           same
``chj_dep_pred``   ``o_launch``              ``[*].tid``, ``[*].ctx``, ``[*].fsn``, ``[*].pc``   ``o_launch[*].valid``                                       same
``chj_dep_pred``   ``o_launch``              ``[*].hash``, ``[*].addr``, ``[*].value``           ``o_launch[*].valid``                                       same
``chj_dep_pred``   ``o_launch_links``        ``[*]``                                             ``o_launch[*].valid``                                       previous
``chj_dep_pred``   ``o_launch_links``        ``[*][*].kind``, ``[*][*].ctx``, ``[*][*].ptag``    ``o_launch_links[*][*].valid``                              same
``chj_dep_pred``   ``o_launch_links``        ``[*][*].chash``, ``[*][*].offset``                 ``o_launch_links[*][*].valid``                              same
``chj_dep_pred``   ``o_launch_links``        ``[*][*].conf``                                     ``o_launch_links[*][*].valid``                              same
``chj_dep_pred``   ``o_rd_set``              all bits                                            ``o_rd_grant``                                              previous
``chj_dep_pred``   ``o_rd_set``              ``[*].kind``, ``[*].ctx``, ``[*].ptag``             ``o_rd_set[*].valid``                                       same
``chj_dep_pred``   ``o_rd_set``              ``[*].chash``, ``[*].offset``, ``[*].conf``         ``o_rd_set[*].valid``                                       same
``chj_pce``        ``o_rd_req``              ``chash``                                           ``o_rd_req.valid``                                          same
``chj_pce``        ``o_complete``            ``jalr_hash``, ``ctx``, ``lookahead``, ``result``   ``o_complete.valid``                                        same
``chj_pce``        ``o_complete``            ``result.target``, ``result.opc``, ``result.ofsn``  ``o_complete.result.valid``                                 same
``chj_pce``        ``o_chain_info``          ``[*].tid``, ``[*].ctx``, ``[*].opc``               ``o_chain_info[*].valid``                                   same
``chj_pce``        ``o_chain_info``          ``[*].ofsn``, ``[*].lookahead``                     ``o_chain_info[*].valid``                                   same
``chj_ras``        ``o_s2_pred``             ``pc``                                              ``o_s2_pred.valid``                                         same
``chj_smt_arb``    ``o_grant``               ``pred_tid``                                        ``o_grant.pred_valid``                                      same
``chj_smt_arb``    ``o_grant``               ``write_tid``, ``write_first``                      ``o_grant.write_valid``                                     same
``chj_smt_arb``    ``o_grant``               ``walk_tid``, ``walk_first``                        ``o_grant.walk_valid``                                      same
``chj_smt_arb``    ``o_cache_grant_tid``     all bits                                            ``o_cache_grant_valid``                                     same
``chj_iso_ctrl``   ``o_flop_clear``          ``[*].sel``                                         ``o_flop_clear[*].valid``                                   same
``chj_apb_regs``   ``o_flush_sel``           all bits                                            ``o_flush_valid``                                           same
``chj_apb_regs``   ``o_flush_asid``          all bits                                            ``o_flush_valid``                                           same
=================  ========================  ==================================================  ==========================================================  ========

Registers
---------

Register offsets are byte offsets on ``i_paddr``. Bits not listed read 0 and ignore writes.

==============  ============  ======  ==============================================================================
Offset          Name          Access  Content
==============  ============  ======  ==============================================================================
0x000           ID            RO      Design code and release number, 0x43484A10
0x004           CTRL          RW      Control fields
0x008           STATUS        RO      Mode and progress
0x00C           FLUSH         WO      Flush command, reads 0
0x010           ERR           W1C     Sticky error flags
0x014           CNT_CTRL      RW      Counter freeze and clear
0x200 + 4*i     CNT_T0[i]     RO      Counter i of thread 0, i = 0 to 63
0x300 + 4*i     CNT_T1[i]     RO      Counter i of thread 1, i = 0 to 63
==============  ============  ======  ==============================================================================

ID
~~

========  ==========  ========  =============================================================================================
Bits      Field       Value     Meaning
========  ==========  ========  =============================================================================================
[3:0]     ``minor``   0         Minor release number
[7:4]     ``major``   1         Major release number, so this release is 1.0
[31:8]    ``design``  0x43484A  Design code, "CHJ" in ASCII
========  ==========  ========  =============================================================================================

ID is read-only: a write returns PSLVERR and changes nothing. ``sw/chj_bpu_regs.h`` gives each
field's shift, mask and value.

CTRL
~~~~

========  ==================  =====  =============================================================================================
Bits      Field               Reset  Meaning
========  ==================  =====  =============================================================================================
[1:0]     ``mode_req``        0      Requested mode. A write of a value other than the current mode starts a mode change
[2]       ``pce_en``          1      Enables the pre-computation engine and the use of its results
[3]       ``lookahead_en``    1      Enables lookahead chains and the use of lookahead results
[5:4]     ``conf_threshold``  2      A usable pre-computation supplies the target only when its confidence is at or above this value
[11:8]    ``wait_limit``      4      Cycles a confident jalr may wait for an in-flight chain, 0 disables waiting
========  ==================  =====  =============================================================================================

A CTRL write is judged by its new ``mode_req``, the field after the byte strobes are applied. A
write whose new ``mode_req`` is 3 returns PSLVERR and writes nothing. Values 0, 1 and 2 are
accepted, and a change can go between any two of them. While ``STATUS.quiesce`` is 1 (a mode
change or a FLUSH kind 1 in progress), a write whose new ``mode_req`` differs from the current
``CTRL.mode_req`` returns PSLVERR and writes nothing, and a write that keeps it writes the other
fields. A change started while a selective walk runs is accepted, and its drain waits for the
walk.

STATUS
~~~~~~

======  ================  ===============================================================
Bits    Field             Meaning
======  ================  ===============================================================
[1:0]   ``mode``          Current mode (reset 0, single thread)
[2]     ``quiesce``       Prediction is stopped for a mode change
[3]     ``walk_busy``     A clean walk is running (reset, mode change or FLUSH kind 1)
[4]     ``init_done``     The reset walk has finished
[5]     ``mode_pending``  A mode change has started and not finished
[6]     ``flush_busy``    An accepted FLUSH command has not finished
[9:8]   ``thread_walk``   Per thread (bit 8 thread 0), a selective walk is pending or running,
                          from a FLUSH command or a context-ID reuse
======  ================  ===============================================================

FLUSH
~~~~~

=======  ==========  =========================================================
Bits     Field       Meaning
=======  ==========  =========================================================
[2:0]    ``kind``    Flush kind (``flush_kind_e``)
[3]      ``thread``  Thread to flush
[5:4]    ``priv``    Privilege level for kind 3
[31:16]  ``asid``    ASID for kind 4
=======  ==========  =========================================================

A FLUSH write is judged in its first access cycle a on the state of cycle a, with the bytes that
are not strobed taken as 0. It is either carried out or refused with PSLVERR. Nothing is queued,
so a refused command must be written again. Kinds 2 to 4 act on thread ``thread``.

=======================================  ==========================================================================
Write                                    Outcome
=======================================  ==========================================================================
Kind 0, 5, 6 or 7                        PSLVERR
Any kind while ``STATUS.quiesce`` is 1   PSLVERR
Kind 1 (all)                             Accepted. ``quiesce`` and ``flush_busy`` read 1 from a+1. Both threads stop predicting, the block drains as for a mode change, walks every table clean and clears ``quiesce`` and ``flush_busy`` after the walk. Accepted during the reset walk and during selective walks, which the drain waits for
Kind 2 to 4 while ``init_done`` is 0     PSLVERR
Kind 2 to 4 for thread 1 in single-      PSLVERR
thread mode
Kind 2 to 4 while ``thread_walk`` of     PSLVERR. A walk of the other thread never refuses it
the thread is 1
Kind 3 with ``priv`` = 2                 PSLVERR
Kind 4 with an ASID that the thread      Accepted, nothing is done and ``flush_busy`` stays 0
has not mapped
Other kind 2 (thread)                    Accepted. Every entry of the thread is removed
Other kind 3 (thread and privilege)      Accepted. Every entry of the thread with that privilege level is removed
Other kind 4 (thread and ASID)           Accepted. Every entry of its context ID is removed, and the map entry stays
=======================================  ==========================================================================

An accepted kind 2 to 4 sets ``flush_busy`` and ``thread_walk`` of the thread from a+1. The
thread predicts nothing from a+1, its retire records train nothing, its snoops are ignored and its
chains are aborted, until the walk has ended. The walk takes 2,048 two-cycle steps in
single-thread mode and 1,024 in the other modes, charged to the thread's slots (its own cycles in
partitioned mode). When it ends both bits read 0 (``flush_busy`` unless another command is still
running) and the thread predicts again. The other thread goes on predicting throughout, with its
minimum share in shared mode. Blocks of the thread that were in flight when the command was
accepted are still sent, redirected and retired, but never train.

ERR
~~~

Write 1 to a bit to clear it.

=====  ====================  ==================================================================
Bit    Flag                  Set by
=====  ====================  ==================================================================
0      ``redirect_range``    A mispredict or replay redirect out of range
1      ``retire_range``      A retire record for an FSN not in flight
2      ``retire_order``      A retire record out of order
3      ``update_drop``       A training update dropped at a full queue
4      ``pcl_tag``           A pre-computation response with a tag that is not outstanding
=====  ====================  ==================================================================

CNT_CTRL
~~~~~~~~

=====  ==========  ============================================================================
Bit    Field       Meaning
=====  ==========  ============================================================================
0      ``freeze``  While 1, no counter changes (reset 0)
1      ``clear``   Writing 1 clears every counter of both threads, also while frozen. Reads 0
=====  ==========  ============================================================================

Counters
~~~~~~~~

Each counter is 32 bits, resets to 0 and wraps. In every cycle it adds the number of times its
event occurred in that cycle, unless frozen. An event that occurs more than three times in one
cycle adds 3. An event in cycle c is visible to a read whose first access cycle is c+1 or later.
Counters 40 to 63 read 0.

Counters 13 to 20, 26 and 28 to 31 belong to the pre-computation units. Each is counted on the thread
of the snoop, chain or block named in the table, in the cycle named there.

Events 7 to 12 and 32 to 39 are counted by training, in the cycle after their retire record. A
record that counts ``ind_mispredict`` counts exactly one of the events 32 to 39, which split the
indirect mispredictions by cause. The architecture document defines each cause. A record that
trains nothing, because a walk of its thread is pending or running or because it carries the
epoch of an earlier walk, counts none of them. Retired jal and calls are counted in no counter, also when
they were mispredicted.

===  ==========================  ====================================================================
i    Event                       Counted per thread
===  ==========================  ====================================================================
0    ``blocks``                  Blocks written into the fetch target queue
1    ``l0_hits``                 Blocks written whose s0 lookup hit in the L0 BTB
2    ``overrides``               Overrides of the L0 prediction in s2
3    ``redir_predecode``         Accepted predecode redirects
4    ``redir_execute``           Accepted execute redirects of kind mispredict
5    ``redir_replay``            Accepted replay redirects
6    ``redir_start``             Accepted start redirects
7    ``retired_cond``            Retired conditional branches
8    ``retired_ind``             Retired jalr and indirect calls
9    ``retired_ret``             Retired returns
10   ``cond_mispredict``         Retired conditional branches at the redirect slot of their block
11   ``ind_mispredict``          Retired jalr and indirect calls at the redirect slot of their block
12   ``ret_mispredict``          Retired returns at the redirect slot of their block
13   ``chain_launched``          Chain entries written in a launch cycle, zero-load chains included
14   ``chain_completed``         Chains that wrote a PBT result, in the completion cycle
15   ``chain_aborted``           Chains aborted by a redirect, a context change, a flush or the FSN scrub, once each, in the abort cycle
16   ``chain_no_trans``          Chains that were not aborted and got "no translation", in the cycle after the response
17   ``pce_usable``              Blocks written into the fetch target queue whose jalr had a usable result
18   ``pce_used``                Blocks written whose target came from a pre-computation
19   ``pce_correct``             Retired jalr and indirect calls that trained, with a used result equal to the retired target
20   ``snoops_dropped``          Snoops not in flight at the start of their cycle, except those of a thread whose selective walk is pending or running
21   ``updates_dropped``         Training updates dropped at a full queue
22   ``ftq_full``                Cycles in which the thread could not predict only because its queue share was reserved, also in the other thread's cycles in partitioned mode
23   ``write_stolen``            Cycles of write slots granted to the thread's training writes (a two-cycle write counts 2)
24   ``inputs_dropped``          Inputs of thread 1 dropped in single-thread mode
25   ``errors``                  Inputs dropped with an error flag
26   ``pcl_rsp_dropped``         Pre-computation responses with a tag not outstanding, in the cycle after the response, counted on thread 0 (in partitioned mode on the thread of tag bit 2)
27   ``pred_slots``              Prediction slots granted to the thread by the arbiter
28   ``pce_wait``                Blocks squashed in s2 to wait for a chain
29   ``learn_dropped``           Learning requests dropped because the thread's learning queue was full
30   ``launch_dropped``          Launch candidates dropped, past the second of their lane or without a free chain entry
31   ``learn_filtered``          Learning requests filtered because they would change nothing
32   ``ind_miss_jump``           Mispredicted jalr that is not an indirect call (a non-dispatch jump)
33   ``ind_miss_unpredicted``    Mispredicted indirect call whose block did not predict a jalr or indirect call at its slot
34   ``ind_miss_no_entry``       Mispredicted indirect call whose PBT entry missed in s2
35   ``ind_miss_no_result``      Mispredicted indirect call whose PBT entry held no valid result
36   ``ind_miss_fsn``            Mispredicted indirect call with a valid result but none usable
37   ``ind_miss_wait_limit``     Mispredicted indirect call predicted again after a wait that ended at its limit
38   ``ind_miss_low_conf``       Mispredicted indirect call whose usable result was not used
39   ``ind_miss_wrong``          Mispredicted indirect call whose used result had the wrong target
===  ==========================  ====================================================================

Modes and isolation
-------------------

The mode is chosen with ``CTRL.mode_req`` and is single thread after reset. A change can go
between any two modes. It stops prediction for both threads, waits until the prediction stages,
the fetch target queue, the fetch output, training, the pre-computation path and every selective
walk are idle, walks every predictor table clean and then switches. FLUSH kind 1 runs the same
sequence and keeps the mode. Instruction cache issue,
retire and training writes go on while it waits, and redirects update the restart PC and context.

A CTRL write in cycle a that starts a change sets ``STATUS.quiesce`` and ``STATUS.mode_pending``
from cycle a+1. Once the block has drained, ``STATUS.walk_busy`` reads 1 for the 2048 cycles of
the walk. In the cycle after the last walk cycle, ``STATUS.mode`` shows the new mode,
``quiesce``, ``walk_busy`` and ``mode_pending`` read 0, and the first block in the new mode can
be predicted. The architecture document gives the drain check cycle by cycle.

.. list-table::
   :header-rows: 1
   :widths: 15 50 35

   * - Mode
     - Tables and queue
     - Prediction slots
   * - Single thread
     - Every table and the whole 64-entry queue belong to thread 0. Thread 1 inputs are dropped
       and counted
     - Thread 0 only
   * - Shared
     - Tables shared with entries tagged by context, queue split 32 + 32
     - Stall-aware round-robin with a minimum share
   * - Partitioned
     - Each table split by thread, queue split 32 + 32, fetch and pre-computation ports
       time-sliced
     - Even cycles thread 0, odd cycles thread 1, for predictions, training writes and walks

A context is the thread, the privilege level and a 3-bit context ID that each thread maps from up
to eight ASIDs. In shared mode these are isolated, so one context never uses another's entries:

* L0 BTB, main BTB, TAGE tagged tables, ITTAGE, dependence table, POT and PBT entries hit only on
  a full context match.
* Bimodal rows carry the full context tag. A row of another context reads as the reset counter
  value 2'b10. The row index also includes the thread, so the threads use separate halves.
* Return stack entries carry the full context tag, and a return whose top entry belongs to
  another context makes no return-stack prediction.
* Each thread has its own return stack, histories, FTQ share and update queue. A thread's global
  and path histories return to their reset state at every context change (a start, or an execute
  mispredict whose privilege or context ID differs or whose ASID takes a new context ID) and at a
  mispredict redirect at a block that was predicted before the last such return, so the
  predictions of a context never depend on what another context executed.
* Selective flushes cover every tagged table, the bimodal rows, the return stacks and the
  pre-computation tables.

What stays shared in shared mode is capacity and time. The two threads, and the contexts of one
thread, compete for L0, BTB, TAGE, ITTAGE, dependence, POT and PBT entries, so one context can
evict another's entries and can see the other's activity in its own prediction rate. They also
share prediction slots, write slots and instruction cache slots under the minimum-share rule.

A thread that needs a ninth ASID reuses a context ID. The execute redirect that brings the new
ASID is accepted as usual and gives the thread the reused context ID, and the block then walks
every table for that thread and context ID before the thread predicts again. The walk starts
three cycles after the redirect and takes at least 4,096 cycles (2,048 two-cycle steps in
single-thread mode, 1,024 in the others). During a mode change or a FLUSH of kind 1 the reuse
walks in the same way until the drain is complete, and the drain waits for its walk. In the drain
cycle and during the clean walk it requests no walk, because the thread then has nothing in
flight and the clean walk clears every table. Entries of the old ASID are therefore never seen by
the new one, and no pre-computation request of a load of the old ASID carries the new ASID. ``STATUS.thread_walk`` shows the walk.

Partitioned mode splits every table by thread and gives each thread every other cycle on every
shared slot and port, so that thread 0's fetch and pre-computation requests, with their transfer
cycles, are bit-identical whatever thread 1 does. This holds under four conditions. The
instruction cache and the load pipeline answer thread 0 independently of thread 1. You present
thread 0's redirects, retire records and snoops on the shared input ports in the same cycles
whatever thread 1 does. The state at the start of partitioned mode is the same. No APB write
differs other than thread 1's FLUSH commands. Because the end of a mode change depends on when
both threads have drained, compare the streams from the first cycle in partitioned mode. The
architecture document gives the split.
