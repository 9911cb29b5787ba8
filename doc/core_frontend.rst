Core front end (IF and AL)
==========================

``dl_core_frontend`` holds the first two stages of ``dl_core``: IF predicts the next 8-byte fetch
block and sends the fetch request to the L0, AL turns the fetched halfwords into up to two
instructions a cycle for decode. Its port is the one the core specification fixes (section Core
of the unit interfaces document); this section describes what is behind it.

===================  =======================================================================
file                 function
===================  =======================================================================
dl_core_frontend     top: connects IF, the predictor and AL; the fetch-port credit assertion
dl_core_fetch        IF: fetch address, request, kill, redirect priority, fetch enable, hold
dl_core_bpred        prediction lookup, speculative history and return stack, training
dl_core_btb          branch target buffer (flops)
dl_core_bht          gshare counters (flops)
dl_core_ras          return-address stack (flops)
dl_core_align        fetch buffer, AL window, two instruction slots, RVC expansion
dl_core_rvc_expand   RV32C expansion (leaf unit, two instances in AL)
===================  =======================================================================

Timing overview
---------------

=============================================  ==============================================
event in cycle t                               effect
=============================================  ==============================================
fetch request accepted, L0 hit                 response in t + 1, instructions to decode in
                                               t + 2
taken prediction for the block fetched in t    target block requested in t + 1: no bubble
``redirect_i.valid``                           buffer emptied at the end of t; ``fetch_kill_o``
                                               and the request for the new address in t + 1;
                                               first instruction to decode in t + 3 on a hit
``issue_i`` and not ``issue_stall_i``          slots consumed at the end of t
``bp_update_i``                                registered; BTB and BHT written at the end of
                                               t + 1
=============================================  ==============================================

In straight-line code the front end offers two instructions every cycle: the unit test measures
1.99 instructions per cycle for 32-bit code in which every other instruction straddles two blocks
(the worst case: 8 bytes per cycle, exactly the fetch width), with the L0 answering every request
in one cycle and the consumer taking two a cycle.

IF: fetch address generation
----------------------------

The fetch address register (bits 31:1) names the block (bits 31:3) and the first halfword to be
used in it (bits 2:1; non-zero after a redirect or a taken branch into the middle of a block).
The request address is the block address, straight from the register. Each cycle the next
address is chosen by priority:

1. ``clear_i``: ``boot_addr_i``;
2. ``redirect_i.valid``: ``redirect_i.pc``;
3. the align stage's refetch (see *Predicted end inside an instruction*): the address of the slot
   0 instruction;
4. before fetch has started (after reset or clear, until ``fetch_enable_i`` or a redirect):
   ``boot_addr_i``, followed every cycle;
5. the request was accepted: the predicted target if the block predicts a taken branch, else the
   next block;
6. otherwise the address is kept.

A request is presented when fetch has started, the address is in the fabric region, fetching is
not stopped, the fetch buffer has a free entry and ``hold_i`` is low. The buffer entry is counted
when the request is accepted, so requests in flight and filled blocks together never exceed the
buffer (credit): a response always has room. The fetch port is valid/ready: a presented request
keeps its address until accepted. It is withdrawn while ``hold_i`` is high, because a held core
emits nothing on any port, and presented again with the same address when the hold ends; its
address changes without acceptance only in a kill cycle, which the fetch-port definition allows
(a request in the kill cycle is a new request).

Timing of the handshake. ``fetch_req_valid_o`` and ``fetch_req_o`` come from registers (the
fetch address, the started and stopped flags, the buffer's positions), with ``hold_i`` one gate
before the port. ``fetch_req_ready_i`` can arrive late in the cluster: inside a group the
redundancy unit's full output check gates the request and the kill on their way to the L0,
whose ready depends on the kill. Every register that an acceptance changes therefore takes its
next value for both outcomes, computed from registers and the presented request, and the ready
selects between them as the last gate (``dl_core_late_sel``, kept apart in synthesis): the
fetch address and the suppress flag in IF, the speculative history and return stack in the
predictor (``fire_i`` is the presented request, ``fire_ready_i`` its acceptance; the return
stack applies ``push_i`` / ``pop_i`` with ``op_valid_i``), and the allocation position and the
block descriptions in the fetch buffer (``alloc_i`` allocates with ``alloc_ready_i``; an error
block needs no acceptance).

A block outside the fabric region (address bit 31 clear) is never sent. IF allocates it as an
error block (data zero, ``fetch_err``) without a request and stops fetching until the next
redirect or clear: its instructions reach decode with ``fetch_err`` set, the first traps at WB,
and the trap redirects. Sequential fetch past ``0xFFFF_FFF8`` wraps to address 0 and so ends in
such a block.

Fetch starts one cycle after ``fetch_enable_i`` is first seen high after reset or clear; the flag
is sticky until the next reset or clear.

Prediction lookup
-----------------

All tables are flops, sized from ``Cfg``; nothing in the front end goes through a RAM wrapper.

=========================  =================================  ==========  ==========
table                      entry                              flow-off.   board-m.
=========================  =================================  ==========  ==========
BTB, ``Cfg.BtbEntries``    valid, tag, halfword offset of     32 x 61 =   8 x 63 =
                           the branch end (2), target 31:1    1,952 bits  504 bits
                           (31), kind: cond, call, return
                           (3); direct mapped
BHT, ``Cfg.BhtEntries``    2-bit saturating counter           512 x 2 =   128 x 2 =
                                                              1,024 bits  256 bits
return stack (4), x 2      return address 31:1; speculative   248 bits    248 bits
                           and resolved copy
global history             ``GhrBits`` (12), speculative and  24 bits     24 bits
                           the repair copy
=========================  =================================  ==========  ==========

The BTB is indexed by the block address bits above bit 3 (``log2(BtbEntries)`` bits) and tagged
with all the remaining address bits, so two blocks never share an entry's prediction. An entry
stores the halfword offset of the *last* halfword of the predicted branch: a 32-bit branch that
straddles two blocks belongs to the second block, which is where the fetch that completes it is
predicted. One branch per block is predicted (the last one trained taken in that block).

The gshare index is ``block address bits [log2(BhtEntries)+2:3]`` xor the history folded onto the
index width (history bit i is xored into index bit i mod width). The same function of the
branch-end block address and the reported history indexes the counter at training, so a branch
trains the counter its prediction used.

In the fetch cycle: the entry hits when it is valid, its tag matches and its branch ends at or
after the first halfword fetched from the block (a branch before a mid-block entry point is not
on the path). A conditional branch is taken when its counter is 2 or 3; a jump, call or return
always. A return (and a return-and-call) takes its target from the return stack when it is not
empty, else from the BTB. The block then ends at the branch (its last valid halfword is the
entry's offset) and carries the taken flag and target; without a taken prediction it ends at
halfword 3.

The lookup path is one cycle from the fetch address register back into it: the BTB read (32:1 or
8:1 multiplexer) and tag compare, in parallel the BHT read (9 or 7 levels of 2:1 multiplexer after
the xor) and the sequential-block incrementer (29 bits), then the taken decision and a three-way
choice of the next address. It contains no adder in series with the tables. This is an estimate
from the logic depth; the front end has not been synthesized yet.

Speculative update and repair
-----------------------------

When the request of a block is accepted (and not discarded by a redirect in the same cycle):

* the history shifts in the predicted direction of a conditional branch the BTB found in the
  block (other kinds and blocks without a hit leave it unchanged);
* a call pushes the address after its last halfword on the return stack, a return pops it, a
  return-and-call replaces the top. The stack is circular: a fifth push overwrites the oldest
  entry, a pop of an empty stack does nothing.

A second copy of the return stack, the resolved stack, follows the calls and returns that the
back end reports on ``bp_update_i`` (``is_call``, ``is_ret``; every resolved branch and jump is
reported once, in program order; the return address is the reported pc + 2 or 4). On
``redirect_i`` the speculative stack is loaded from the resolved one, including a report of the
same cycle (the mispredicted branch's own). So a mispredicted call or return, and every push and
pop predicted for blocks behind a mispredict, are undone. A WB redirect (trap, mret, debug entry)
repairs from the same copy; calls that EX resolved but that a trap then discarded stay in it
(a cost in mispredicts only). The align stage's own refetch (``fix_valid``) does not repair.

Every instruction carries the history its block was looked up with (``fe_instr_t.ghr``); the back
end returns it in ``bp_update_i.ghr``. A report with ``mispredict`` set stores the repaired
history: the reported history, with the actual outcome shifted in for a conditional branch. On
``redirect_i`` the history is loaded from that copy, or straight from the report when it arrives
in the redirect cycle itself; so the back end must send the mispredict report in the redirect
cycle or earlier. A redirect for a trap also loads the copy (the history of the last mispredict);
that costs accuracy only.

Training
--------

``bp_update_i`` is registered; one cycle later:

* the BHT counter of a conditional branch counts up when taken, down when not;
* a taken branch or jump writes its BTB entry (tag, branch-end offset, target, kind from
  ``is_cond``, ``is_call``, ``is_ret``): allocation on the first taken execution, replacing
  whatever the entry held;
* a report with ``taken`` and ``is_cond`` both clear is an instruction that is no branch but was
  predicted taken: the back end redirects to the next instruction and reports it so; the entry
  predicting a branch ending at that instruction's last halfword is invalidated.

A not-taken conditional branch leaves the BTB alone.

Fetch buffer
------------

The buffer is a FIFO of four 8-byte blocks (``BufEntries`` in ``dl_core_align``; four is the
fewest that keep a one-cycle L0 streaming when every instruction straddles two blocks: an entry
is allocated at the request, filled one cycle later, and its last halfword may be consumed two
cycles after that). An entry holds:

==============  ========  ===============================================================
field           bits      meaning
==============  ========  ===============================================================
filled          1         the response (or the error-block allocation) has arrived
data            64        four halfwords, zero when the response had ``err``
err             1         fetch error: every instruction touching the block has fetch_err
block           29        block address
start, end      2 + 2     first and last valid halfword
taken, target   1 + 31    prediction: the instruction ending at ``end`` is predicted taken
ghr             12        history of the lookup
==============  ========  ===============================================================

572 bits in all. Three pointers walk it: allocation (IF), fill (responses in order) and read
(AL); the allocation and read positions carry a wrap bit, and their difference, the count of
allocated entries, gives ``space`` (so each side is a register of its own: the read side is
selected by the late issue stall, the allocation side by the late fetch acceptance, and the two
selects never meet in one next-state function). A read position (halfword in the head block)
says how much of the head is consumed; a *fresh* flag makes a newly reached head start at its
``start`` without needing that value at the time the previous block is freed.

Because an erroneous block reads as zero, each of its halfwords is a 16-bit (illegal) instruction
with ``fetch_err``; a 32-bit instruction whose first halfword is good and whose second halfword
lies in an erroneous or non-fabric block is delivered as 32 bits with ``fetch_err`` set.

AL: alignment and RVC expansion
-------------------------------

AL is combinational from the buffer registers. The valid halfwords of the head block H from the
read position, followed by those of the next block N from N's ``start``, form a window of four
halfwords (two 32-bit instructions at most). N is the block that follows H on the predicted
path: the next sequential block, or the target block after a taken prediction. Slot 0 starts at
window halfword 0; bits 1:0 = 11 mark a 32-bit instruction, whose second halfword is the next
window halfword, in H or, for a straddling instruction, at N's start. Slot 1 starts after slot 0.
A slot is valid when all its halfwords are in filled blocks; slot 1 only with slot 0.

Per slot: ``pc`` from the block and halfword of its first halfword; ``raw`` the fetched bits (low
16 for RVC); ``instr`` the raw bits of a 32-bit instruction or the expansion of an RVC one by
``dl_core_rvc_expand``, 0 when the expander reports it illegal (0 is an illegal instruction for
the decoder as well; ``fe_instr_t`` has no separate illegal flag); ``fetch_err`` from the blocks
of both halfwords; ``pred_taken``, ``pred_target`` and ``ghr`` from the block holding its last
halfword, ``pred_taken`` only when that halfword is the block's predicted end.

``issue_i`` consumes one or two slots: the halfwords consumed advance the read position; a block
is freed in the cycle its last valid halfword is consumed (two blocks may be freed together).
``issue_i`` is the back end's offer; ``issue_stall_i`` (the back end's EX stall) cancels it. The
stall arrives late in the cycle (it is made from the scratchpad grant), and the offer itself
comes from decode and pairing of the slots that AL presents in the same cycle, so the read side of
the buffer (read pointer, count, filled flags, read position, fresh flag) is computed from
registers for each number of slots taken (none, slot 0, slots 0 and 1); ``issue_i`` picks one
(``issue_i[1]``, then ``issue_i[0]`` with the hold), and ``issue_stall_i`` selects between that
and taking nothing, each as a late select in front of the registers (``dl_core_late_sel``, kept
apart in synthesis). The ``space`` register's next value is likewise computed from the count of
this cycle for each outcome of the stall and of the fetch acceptance (full when the count stays
at the buffer size or grows to it; whether a block is freed comes with the state of each number
of slots taken), and the stall, then the acceptance, select last: neither reaches the positions'
adders and their compare.

Measured with OpenSTA on the netlists of ``make synth-dl_core_frontend`` (2026-12-19, before
and after this arrangement; the unit's inputs at the 30 % budget of 750 ps): from
``issue_i`` to the space flag +1,175.4 ps before, +1,398.0 ps after, to the read position
+1,258.3 ps before, +1,531.1 ps after (these seven flops, space flag, read position, halfword
and fresh flag, were the endpoints of the align-stage class of the cluster's third run, -79.3
ps, *Implementation*, Third run); from ``issue_stall_i`` to the space flag +1,540.0 ps before,
+1,591.1 ps after. The unit's worst path, the read position through the window to
``instr_o``, is 95 ps longer (+734.4 ps before, +639.1 ps after: the read position now also
feeds the three precomputed states). The cluster has not been timed with this change.

Predicted end inside an instruction
-----------------------------------

A BTB entry can predict a branch end on the first half of a 32-bit instruction (an entry for
code that has changed, or a jump into the middle of an instruction). That instruction's second
halfword is then not on the fetched path, and no correct instruction can be formed. When this
instruction is in slot 0, AL requests a refetch: it acts like a redirect to the instruction's own
address, with the prediction of the first refetched block suppressed and the history restored
to that of the block; the BTB entry is invalidated one cycle later. In slot 1 the instruction
is simply not offered, and is handled when it reaches slot 0. The cost is the redirect penalty.

Redirect and kill
-----------------

``redirect_i`` is taken in the cycle it is valid, as if registered: at the end of that cycle the
buffer is emptied (every pointer and filled flag cleared), and the fetch address, history and
stop flag are set. In the next cycle ``fetch_kill_o`` is high, any response in that cycle is
dropped (it belongs to an older request: a new one cannot be answered in its acceptance cycle),
and the request for the new block may be accepted. The L0 discards every older request. A
redirect to a 2-byte aligned address fetches the enclosing block with the leading halfwords
marked invalid (``start``). Instructions delivered up to and including the redirect cycle belong
to the old path; the back end discards those it does not want. ``redirect_i`` has priority over
the align refetch.

clear, hold and fetch enable
----------------------------

``clear_i`` returns every control flop to its reset value in one cycle: fetch address (it loads
``boot_addr_i``), started, stop and suppress flags, buffer pointers and filled flags, return
stack pointer and count, both histories, the training register's valid bit, every BTB valid bit
and every BHT counter (weakly not taken). The kill flag is set by reset and by clear, so the
first cycle after either asserts ``fetch_kill_o`` and drops any response still coming. Data
flops (buffer contents, BTB fields, return stack entries) are only used under a valid bit and are
not cleared.

``hold_i``: no request (one presented and not accepted is withdrawn), ``issue_i`` is
ignored, training reports are not written into the tables (the held back end presents them
again; a mispredict report still sets the repair copy of the history), and no align refetch
starts. Responses to requests sent before the hold are written into their entries, whose
space was reserved at the request, so nothing is dropped for lack of room. ``redirect_i`` is
still taken during a hold, so that a restore can set the resume address while the core is held;
taking the same redirect again after the hold only refetches the same address. ``fetch_enable_i``
is sampled during hold as well.

Assertions
----------

At the end of each module, under ``ifndef SYNTHESIS``: fetch request stable until accepted or
killed, no new request during hold, no allocation and error block in one cycle (IF); no
allocation when full, no fill of a free or filled entry, count range, read position inside the
head block, ``issue_i[1]`` only with ``issue_i[0]``, consumed slots valid, slot 1 only with slot 0
(AL); responses never more than the requests in flight, in-flight count within the buffer (top).

Verification
------------

The unit test bench is ``dv/core_frontend`` (``make test_core_frontend_<name>``); the reference
is written from the specification, not from the RTL:

* the instruction image is a hash of the address, with a share of error blocks; the memory agent
  answers in order after a random latency (one cycle, or up to eight more on a miss), with random
  ready, garbage data on error responses, and discards its queue on kill. It checks alignment, no
  request outside the fabric region, none before fetch enable, none new in a hold, no withdrawn or
  changed request before acceptance outside a kill cycle;
* the consumer takes 0, 1 or 2 instructions a cycle at random. Every delivered instruction is
  compared with the reference model's instruction at its PC: raw bits, length, RVC expansion (an
  expansion model of the test bench written from the RVC chapter of the ISA manual), fetch_err
  (error block or address bit 31 clear). Every instruction must follow the previous one's
  prediction (or the last redirect), and while on the architectural path it must be the one at
  the expected PC (PC += 2 or 4), so no instruction is skipped or duplicated;
* random redirects (to fabric addresses, to addresses below 0x8000_0000, and just below 2^32 to
  wrap), traps on fetch errors, random holds, and clears inside a hold with a new boot address and
  a late fetch enable;
* with branches, a program model decides branch sites (conditional with a taken rate, jump, call,
  return, return-and-call) on first execution; the consumer acts as the back end: a wrong
  prediction ends the architectural path, the redirect follows after a random delay together with
  the training report (the report carries the delivered history); correct branches are reported
  in order; wrong training reports are mixed in to create stale BTB entries, which exercise the
  invalidation and the align refetch.

Tests: ``seq`` and ``seq_s2`` (straight-line code; the second with more backpressure, misses and
errors), ``seq_bm`` (board-mgmt), ``pred``, ``pred_s2`` and ``pred_bm`` (branch programs),
``pred_loop`` (a 256-byte program of biased branches in 16-bit code: at most 5 % of taken or
mispredicted branches may be mispredicted; 0 % measured on its seed, at most 1 % on seeds 8 to
30), ``throughput`` (32-bit straddling code, no stall: at least 1.95 instructions per cycle
required, 1.99 measured). Redirects also arrive during holds (as a restore would send them).
Each test checks that it exercised what it claims (redirects, redirects during hold, errors,
straddling instructions, clears, mispredicts, right taken predictions) and ends with ``PASS`` or
``FAIL``.

Random programs whose targets land in the middle of 32-bit instructions run the same block with
two instruction alignments; the BTB entry learned on one is removed on the other (as a non-branch
report or an align refetch), so such code keeps mispredicting. Real code does not do this; the
cost is performance only.

Not covered yet: return stack and history repair are checked through the correctness of the
stream and the loop test's mispredict rate only, not entry by entry (the core's deep-recursion
program ``recursion.c`` exercises the return stack against Spike); no timing figures from
synthesis.
