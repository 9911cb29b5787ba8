Rapid recovery unit (``dl_recovery``) microarchitecture
=======================================================

``dl_recovery`` keeps one SECDED-protected backup set of the architectural state of every main
core (cores ``0 .. N/2 - 1``, one per group slot), keeps a replay log of the data accesses of
every group slot that have left the group but whose instruction has not committed, and runs the
recovery sequence of a group: hold, drain, check every backup word, synchronous clear, parallel
restore, release, replay. The same sequence copies the main core's state into every member when
the split-lock state machine of ``dl_hmr`` locks a new group (*Redundancy unit*, Split-lock).
The ordering contract is the architecture's *Commit, backup and rollback*; the boundary with the
core and the redundancy unit is *Unit interfaces*, Redundancy and recovery. The scheme follows
the reference paper on hybrid modular redundancy in RISC-V clusters, section "Fault Recovery"
(rapid recovery extension and software re-synchronization).

``N = NumCores``, ``G = N/2`` group slots. Group slot ``g`` is the slot of pair ``g`` and of
triple ``g``; its main core is core ``g``; its *main slot* is core slot ``g``.

.. contents::
   :local:

Files
-----

File list ``rtl/recovery/recovery.f``: the unit's own sources only, read after
``rtl/pkg/pkg.f``, ``rtl/common/common.f`` and the redundancy unit's package, so that
``rtl/dl_cluster.f`` nests it without declaring a package twice (the lint wrapper reads
``rtl/hmr/hmr.f`` and then ``rtl/recovery/recovery.f``). Lint wrapper
``lint/dl_recovery_lint.sv`` (``dv/recovery/unit.mk``).

=========================  ======================================================================
module                     function
=========================  ======================================================================
``dl_recovery_pkg``        backup word layout, sequence states, register offsets and fields
``dl_recovery``            top: one backup set, one replay log and one sequence controller per
                           group slot, the register page, restore fan-out to the cores,
                           membership decode; assertions
``dl_recovery_backup``     one backup set: report stage register, SECDED encoders, the word
                           flops, the check pipeline with in-place correction, restore read
``dl_recovery_replay``     replay log of one group slot and its interposition on the main slot's
                           data port
``dl_recovery_ctrl``       sequence controller of one group slot
``dl_recovery_regs``       register target, page ``PageRecovery``
=========================  ======================================================================

Backup set (``dl_recovery_backup``)
-----------------------------------

Words
~~~~~

A backup set is ``BackupWords = 82`` words of 39 bits (``dl_secded_enc`` Hsiao (39,32):
``{check[6:0], data[31:0]}``), in flops (they are written every cycle, and written and read in
parallel during a restore, so no RAM macro fits):

=============  ==========================================================================
word index     content
=============  ==========================================================================
0 .. 30        x1 .. x31 (word ``r - 1`` holds ``xr``)
31             next PC (``dl_backup_t.next_pc``)
32 .. 81       ``dl_csr_state_t`` packed (``CsrStateBits`` = 1583 bits): CSR word ``j``
               (index ``32 + j``) holds bits ``[32j + 31 : 32j]`` of the packed struct; the
               last word (``j = 49``) holds bits 1568 .. 1582 in its data bits 14 .. 0 and
               zeros above
=============  ==========================================================================

The whole ``dl_csr_state_t`` is kept, as the unit interfaces define it: privilege, mstatus
fields, mtvec, mepc, mcause, mtval, mscratch, mie, mcounteren, mcountinhibit, the counters
(mcycle, minstret, the HPM counters and their event selectors) and the PMP configuration and
address registers; fields that do not exist in a configuration are 0 in the report and stored
as 0.

Each register word has a *valid* bit (control state, reset 0). It is set when the word is written
and cleared for every register word of set ``g`` in every cycle in which core ``g`` is a helper in a
group (its register file then follows the group's, and no report that describes such a cycle is
taken: *Writing*, Helper flag). The CSR and PC words share one valid bit with the same rule. An
invalid word is not checked and is restored as 0. (Out of reset a core's registers are undefined, so
a register that was never written may be restored as 0.) A helper's boot code reloads every register
after it leaves a group (*Redundancy unit*, Split-lock, software protocol), which makes the set
valid again.

Writing
~~~~~~~

The source of set ``g`` is the backup report of main slot ``g``, ``slot_out[g].backup`` of
``dl_hmr``: core ``g``'s own report when it is independent, the main core's report in a pair,
the bitwise majority in a triple. The write is registered (*report stage*):

* cycle ``t``: the report of slot ``g`` and its *accept* bit are registered (``report_q``,
  ``accept_q``). ``report_q`` is loaded under an early enable (*capture*: the controller is idle,
  replaying included, or in ``RecSwWait`` / ``RecSwReload``, and core ``g`` was not a helper in
  cycle ``t - 1``: flops only, *Helper flag* below); the late part of the decision reaches
  ``accept_q`` alone. ``accept`` = capture, and, in idle, the controller does not trigger in cycle
  ``t`` (in ``RecSwWait`` and ``RecSwReload``: the triple has a majority in cycle ``t``), and, in
  dual mode, ``group_mismatch[g]`` of ``dl_hmr`` is 0 (the pair's full check of cycle ``t`` passed);
  in triple mode the voted report is accepted whenever the controller does not trigger (one
  differing member does not trigger when the policy defers re-synchronization). ``group_mismatch``
  is late in cycle ``t``; it reaches only the flop of ``accept_q``;
* cycle ``t + 1``: if ``accept_q``, the encoders (two register words, the PC, the 50 CSR words)
  code ``report_q`` and the set takes the words at the end of the cycle: register word
  ``rf_waddr[i] - 1`` for each ``rf_we[i]`` (slot 1 wins when both write one register; writes
  to x0 are dropped), the PC word and every CSR word. In the same cycle ``report_q.mem_retire``
  retires the oldest replay-log entry (below). Encoders sit between two registers.

A trigger in cycle ``t`` (mismatch, replay fault, lock, software request) clears ``accept`` for
the report of cycle ``t``, and the controller leaves idle at the end of cycle ``t``, so no report
of cycle ``t`` or later is written until the release (*frozen* set). The report of cycle
``t - 1``, checked in cycle ``t - 1``, is still written at the end of cycle ``t``.

*Helper flag.* The report of cycle ``t`` describes the commits of cycle ``t - 1`` (below), and
the helper flag of that cycle decides it: ``report_helper_q``, one flop per set (reset 0) that
holds ``core_helper[g]`` of the cycle before, clears *capture*, and with it ``accept_q`` and the
retire, for a report whose cycle ``t - 1`` had core ``g`` as a helper. (A combinational report,
``RetireOnResponse`` = 1, describes the commits of its own cycle ``t``, and ``core_helper[g]`` of
cycle ``t`` decides.) At the two edges:

* core ``g`` leaves a group (exit, aborted entry, split) and is independent from cycle ``E``:
  slot ``g`` carries core ``g``'s own bundle from cycle ``E``, but its report of cycle ``E``
  describes the commits of cycle ``E - 1``, which were the group's (core ``g``'s register file
  followed the group's; the group's report retires their accesses in the log of the group's
  slot). It is not taken: no register word is written and slot ``g``'s log retires nothing. The
  first report taken is that of cycle ``E + 1``;
* core ``g`` becomes a helper in cycle ``H``: the report of cycle ``H`` describes core ``g``'s
  own last independent commits, so it is taken like every report of core ``g`` alone, its retire
  included. It carries nothing: slot ``g`` is idle (all zero) from cycle ``H``, and a core
  becomes a helper only at a lock, asleep in cycle ``H - 1`` with its slot idle and every access
  retired, or before it has started (*Redundancy unit*, Split-lock, Entry; Mode requests, case
  3). Its PC and CSR words are written with 0 and stay invalid, as the valid bits are cleared
  from cycle ``H``.

Ordering argument (registered core report, unit interfaces, Redundancy and recovery). The report
of cycle ``t`` describes the commits of cycle ``t - 1``; it is compared in cycle ``t``. The set
therefore holds, after a trigger in cycle ``t``, the state after the commits of cycle ``t - 2``,
the last ones whose report was checked (cycle ``t - 1``). Every data access that left the group
(granted, not cancelled at the main slot) and whose instruction was not among those commits has
a replay-log entry that no accepted ``mem_retire`` has retired: an entry is retired exactly by the
accepted report that carries the instruction's commit (or trap). The restored state plus the log
is therefore exactly the state before those accesses plus their responses. With a combinational
report (the report of cycle ``t`` describes the commits of cycle ``t``, and ``mem_retire`` is
0, as the core had it before its report was registered), the same holds with every index one
lower, except that ``mem_retire`` is not there; ``dl_recovery`` can then derive it (parameter
``RetireOnResponse`` = 1): the retire of
the report of cycle ``t`` is "the oldest logged entry received its response in cycle ``t``".
That is exact for such a core, whose instruction with a granted, uncancelled access leaves WB in
its response cycle (WB stalls only for an outstanding response or ``hold_i``). ``dl_cluster``
sets ``RetireOnResponse`` = 0: the core registers its report and drives ``mem_retire``.

Check with in-place correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CheckLanes = 16`` decoders (``dl_secded_dec``) read the set in ``CheckBeats = 6`` beats: beat
``b`` reads words ``16b .. 16b + 15`` (words 82 .. 95 do not exist). For each valid word of the
beat a single error is corrected in place: the decoder's data is re-encoded and written back at
the end of the beat (the set is frozen, so nothing else writes it); a double error sets the
*uncorrectable* flag. The number of corrected words is added to CORR_COUNT[g], the number of
uncorrectable ones to UNCORR_COUNT[g]. After the check every valid word is a correct codeword,
so the restore reads the data bits directly (no decoder on the restore path): correctable
errors are corrected on restore. The beat mux (6:1), the decoder and the 16-input OR into the
controller's next state are one cycle from flops.

Restore read
~~~~~~~~~~~~

Restore beat ``k`` (``k = 0 .. 15``) presents ``dl_restore_t``: ``rf_we[0]`` for ``x(2k + 1)``,
``rf_we[1]`` for ``x(2k + 2)`` (``k < 15``; beat 15 writes x31 only), data = the words' data bits
(0 for an invalid word); in beat 0 also ``csr_we`` with the unpacked CSR words and ``pc_we`` with
the PC word. Reading is a 16:1 select of word pairs by the beat counter (a flop), then the
membership select in ``dl_recovery`` (below).

Replay log (``dl_recovery_replay``)
-----------------------------------

One per group slot, inserted on main slot ``g``'s data port between ``dl_hmr``'s slot side
(``slot_out[g].data_req*``, ``data_cancel``; ``slot_in[g].data_gnt``, ``data_rsp*``) and the
slot's ``dl_data_router``. It logs in every mode (an independent core never rolls back, and its
entries simply retire), so that entering or leaving a group never changes its state.

Entries
~~~~~~~

``Cfg.ReplayEntries`` entries (4 in both presets), a circular buffer with a head (oldest), a
response pointer, a replay pointer and a tail. An entry holds the request (``dl_data_req_t``:
address, write flag, byte enables, write data, AMO), the response (``dl_data_rsp_t``: data and
error) and a response-valid bit.

* *Create*: in a cycle where the router grants a request of the main slot and the request is not
  cancelled (``data_cancel`` of the grant cycle), the request is written at the tail. The entry
  data are written on the grant; the cancel, late, only decides whether the tail advances.
* *Response*: a small in-order FIFO (depth ``ReplayEntries``) records for every forwarded grant,
  cancelled or not, whether it created an entry; each router response pops it and, for a logged
  access, is written into the entry at the response pointer. The response is taken from the
  router's answer into ``slot_in[g]``, which ``dl_hmr`` fans out unchanged to every member, so
  every member saw exactly that value.
* *Retire*: the report stage's accepted ``mem_retire`` (or the derived retire, above) removes the
  head entry (it has its response: asserted).
* *Full*: ``block_q`` (a flop) is 1 while the log holds ``ReplayEntries`` entries; the request
  valid to the router is then 0 and the core's request waits ungranted (valid/gnt allows it).
  A scratchpad access lives from its grant (cycle ``t``) to the report stage's retire (end of
  ``t + 3``), so four entries never fill with one access per cycle.

Replay
~~~~~~

At the release of every sequence the replay pointer is set to the head (after a lock the log
is empty: the main core slept with every access committed and retired); *replaying* (a flop) is
1 while the replay pointer has not reached the tail. While replaying:

* the request valid to the router is 0 (nothing is forwarded);
* the grant to the group is the group's own request valid (grant in the request cycle, as the
  scratchpad would);
* the response in the next cycle is the entry's (data or error), from a flop;
* the request is compared with the entry: address, write flag, byte enables, write data and AMO.
  A difference of an uncancelled access is a replay fault (``FaultReplay``; the compare ends in
  a flop). The entry's response is delivered all the same; the fault starts the sequence again
  in the next cycle (also when it was the last entry, whose replay has ended by then), and from
  the cycle after the differing access no request is forwarded (``stop_q``: the request waits
  ungranted) until the next replay start or flush, so that nothing of a diverged stream reaches
  memory;
* a cancelled replay grant (an older instruction of the re-executed stream traps, as it did the
  first time, when that access was cancelled too and left no entry) is answered with the entry's
  response, as the data port requires, but consumes no entry and is not compared;
* the replay pointer advances on every uncancelled replay grant; the entries stay until
  retired;
* interrupts and debug halt requests of the main slot are masked (``irq_mask_o[g]``, applied in
  ``dl_cluster`` to ``slot_in[g].irq`` and ``debug_halt_req``; also in ``RecSwReload``:
  *Uncorrectable word*, below) from the release until the replay ends, so that the re-executed
  stream reaches its logged accesses before any interrupt is taken;
  they are delivered after the replay (an interrupt that was pending at the rollback is then
  taken, as it would have been the first time);
* the main slot sleeping (``slot_sleep_i``: sleep and no wake) while entries remain to replay is
  a replay fault, like a differing access (*WFI during the replay*, below);
* a watchdog of ``ReplayTimeout = 1024`` cycles without a replay grant, counted only while the
  controller is idle and the group is not held, is a replay fault.

*WFI during the replay.* A stream that re-executes the first one faithfully never sleeps before
its last logged access, so the replay has no wake to reproduce:

* every report is accepted while the controller is idle, except the report of the trigger cycle
  (*Writing*); the frozen set therefore holds every commit up to the cycle before the trigger's
  report, and an instruction that is not in the set committed at the earliest in the cycle
  before the trigger (report of cycle ``t`` = commits of cycle ``t - 1``);
* the core commits a WFI alone, after every older instruction, and sleeps from the cycle after
  (core, write-back stage); a younger instruction issues only once the WFI has committed and the
  core has woken again, so its access is granted at least three cycles after the WFI's commit;
* the members are held (or, for a triple whose majority stands, quiesced: nothing new is
  forwarded or logged) from the cycle after the trigger, so every logged access was granted at
  the latest in the trigger cycle ``t``. A WFI that is not in the set committed at ``t - 1`` or
  later, so no access after it can have been granted by ``t``: no logged access is younger than
  a WFI of the re-executed stream. The same holds for a restart, whose set was frozen at the
  first trigger or updated only by accepted reports since the release;
* the last logged access ends the replay in the cycle after its replay grant, and its own
  instruction, which a later WFI waits for, commits only after its replay response.

The same argument holds for an interrupt or a debug halt taken between two logged accesses (it
would flush the younger access's instruction, whose access had already left; the core takes an
asynchronous event only before an instruction whose access has not been sent), which is why the
masks stay on for the whole replay. A main slot that sleeps while entries remain to replay has
therefore left the logged stream (a restored state that differs from the first run without a
detected error, for instance): the replay fault comes in the next cycle, from the sleep
registered with the compare's flop, rather than after the watchdog's 1024 cycles. An interrupt
that was pending at the rollback, and one that arrives during the replay, waits behind the mask
and is taken after the last logged access, where the first execution could take it too. Each
sequence that such a fault starts replays the same restored state, so a stream that diverges
every time ends held after ``MaxRestarts`` restarts (*Second mismatch*), which is right: the
restored state, the only copy, does not reproduce the accesses that left.

The log is flushed (every pointer to 0; nothing is outstanding then) when the members are
cleared without a restore: at the split of a held group and at the clear that starts a
software reload (``RecSwReload``); its entries then belong to no instruction that will run
again.

Once the replay pointer reaches the tail, requests are forwarded and logged again. A withdrawn
blocking read's retry value (``RegRetryValue``) is an ordinary logged response; the re-executed
load receives it and software re-issues the read. A quiesced majority receives the retry value
before the rollback and may commit the load and run on to its re-issue (which waits
ungranted); the rollback takes those commits back, and the re-executed load is answered from
the log with the same value, so the read still leaves the group once.

So no store, AMO, SC, work-queue pop, claim or clear-on-read is performed twice: every access
performed before the rollback point has its instruction in the restored state, every one after
it is answered from the log.

Data-port interposition timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The only logic on the main slot's paths is a 2:1 select on each, selected by flops
(``no_forward`` is the OR of ``replaying_q``, ``block_q``, ``stop_q`` and the controller's
``quiesce_q``; ``deferred_q`` holds a deferred access, *When the hold starts*), except the
cancel, which also takes the controller's late trigger:

==========================  ====================================================================
path                        logic
==========================  ====================================================================
request valid to router     ``deferred_q ? (reissue && !block_q) : (no_forward ? 0 : valid)``
request to router           ``deferred_q ? deferred request (flop) : request``
cancel to router            ``deferred_q ? 0 : (cancel || (defer && !scratchpad))``
                            (``defer``: late, the trigger of a triple whose majority stands;
                            ``scratchpad``: the request's address decodes to the scratchpad)
grant to the group          ``replaying_q ? valid : (router grant && !deferred_q)``
response valid and data     ``replay_rsp_q ? entry response (flop) : deferred answer ? 0 :
                            router response``, the router's valid masked by the response
                            FIFO's head bit that marks the deferred access's cancelled
                            forwarding
==========================  ====================================================================

``reissue`` is 1 in ``RecSwWait``; the *deferred answer* is ``deferred_q`` while the group is
held and the response FIFO is empty (no router response can come in that cycle). Entry writes,
the compare and the pointers are registered off these paths.

The cancel toward the router is on the compare chain (*Implementation*, Path budgets of the
compare chain): the group's cancel and the redundancy unit's compare flags arrive at 1700 ps
after the clock edge and ``rtr_cancel_o`` is due by 1900. ``defer`` is therefore not built
behind the controller's trigger logic. With ``E`` = the controller idle, the group a triple,
no lock requested, no replay fault and the log not replaying (all flops or early inputs),
``defer`` = ``NOT nomajority AND (E AND main_mismatch OR E AND NOT DEFER_TRIPLE AND mismatch OR
E AND RESYNC)``, which equals the trigger of a triple whose majority stands outside the replay
(asserted in ``dl_recovery_ctrl``). The controller gives the three early terms; the early
terms with the request's region and ``deferred_q`` folded in, the late cancel and the three
compare flags meet in one kept gate module, ``dl_recovery_cancel_gate`` (``keep_hierarchy``,
as the redundancy unit's request and hold gates), two levels of gates from the late inputs::

    rtr_cancel = NOT deferred_q AND (cancel OR NOT nomajority AND (a AND main_mismatch
                                                                   OR b AND mismatch OR c))

with ``a``, ``b``, ``c`` the three terms ANDed with the request's region outside the
scratchpad (asserted equal to the select above).

The release (``group_release_o``) is on the same chain: in the last restore beat a trigger of
that cycle restarts the sequence instead of releasing the group, and ``dl_hmr`` loads its held,
lock and split-lock state and, through an exit applied at the release, its registered selects
from the release. It is due out of the unit by 1800 ps (the compare flags in at 1700). In the
last restore beat the release is ``NOT trigger``, and the trigger there is the compare trigger
alone, so the release is built as one kept gate module, ``dl_recovery_release_gate``, from
early terms (the last restore beat, the mode, the policy, the software reload's release) and
the three compare flags, two levels of gates behind them::

    release = sw_release OR last_beat AND NOT (dual AND mismatch OR triple AND (nomajority OR
                                               main_mismatch) OR outvote AND mismatch)

with ``outvote`` = triple AND NOT DEFER_TRIPLE; asserted equal to the controller's release.

Run on the RTL with both gates (2026-12-19, ``make JOBS=2 test TESTS=...``): the unit benches
``recovery_directed``, ``recovery_directed_bm``, ``recovery_exit`` and ``recovery_exit_bm``
pass, and at board-mgmt every ``top_rec_*_bm``, ``top_upset_*_bm`` and ``top_sl_*_bm`` test
(31): 29 pass, the two listed failures ``top_rec_defer_exit_bm`` and ``top_sl_barrier_dma_bm``
fail as listed (*Known issues*). ``make perf_top_recovery`` (flow-offload) was not run on
this RTL; the gates change no cycle (their outputs are asserted equal to the selects they
replace).

Outstanding count and drain
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``outstanding`` = depth of the response FIFO: forwarded grants (cancelled ones included) whose
response has not come, plus a deferred access (*When the hold starts*) not yet answered to the
group. The drain ends in the first cycle with ``outstanding = 0``; while the
controller is in ``RecDrain`` (held or quiesced) or ``RecHeld``, ``rec_withdraw[g]`` is 1
(``dl_cluster``: ``reg_withdraw[g] = rec_withdraw[g] || slot_out[g].wake``), so a parked
blocking read of the group is answered within two cycles (unit interfaces, Blocking reads, park
and withdraw) with its data, if it was satisfied, or with the retry value; both land in the
log. A read already satisfied has its response in flight or
in the log.

Sequence controller (``dl_recovery_ctrl``)
------------------------------------------

States (``rec_state_e``, also GROUP_STATE[g].STATE):

=====  ================  =======================================================================
code   state             behaviour
=====  ================  =======================================================================
0      ``RecIdle``       backup written from accepted reports; triggers evaluated
1      ``RecDrain``      members held (a first trigger of a triple whose majority stands: the
                         outvoted member held, the majority quiesced until the check is done,
                         below); withdraw; check beats 0 .. 5 run in parallel with the drain;
                         leaves when both are done
2      ``RecClear``      one cycle: ``rec_clear_o[g]`` (synchronous clear of every member, with
                         the hold; ``dl_hmr`` forces the main slot's fetch kill in this cycle)
3      ``RecRestore``    16 restore beats to every member; ``group_release_o[g]`` in beat 15
4      ``RecSwWait``     triple, uncorrectable word, majority never held:
                         ``sw_recovery_irq_o[g]`` = 1 until the group writes a non-zero value
                         to its SP register; then, in
                         the first cycle the main slot sleeps (``sleep`` and not ``wake``) with
                         nothing outstanding, one cycle of hold and clear of every member
5      ``RecSwReload``   software re-synchronization running (members cleared at entry to the
                         state, then running); ends when the group writes 0 to its SP
                         register, with ``group_release_o``
6      ``RecHeld``       pair with an uncorrectable word, or restart limit reached: the group stays
                         held; left only by the split of the group (EN = 0, which clears every
                         member)
=====  ================  =======================================================================

Triggers (evaluated in ``RecIdle`` and, for the restart, as below), in cycle ``t``:

* dual mode: ``group_mismatch[g]``; code ``FaultDualMismatch`` (logged by ``dl_hmr``);
* triple mode: ``group_nomajority[g]`` (two members differ, or a second member after the first),
  ``group_mismatch[g]`` when POLICY.DEFER_TRIPLE is 0, and ``core_mismatch[g]`` (the main core
  differs from the vote) whatever the policy; code ``FaultTripleOutvote`` (logged by ``dl_hmr``
  with every differing member). DEFER_TRIPLE = 1 defers only the re-synchronization of an
  outvoted helper: an outvoted main core is re-synchronized at once (*Outvoted member*);
* a replay fault (``FaultReplay``, logged by ``dl_recovery``);
* RESYNC[g] written by software (triple mode only, idle and not replaying; cause
  ``FaultNone``);
* ``sync_req[g]`` of ``dl_hmr``: the split-lock state machine has locked a new group (*lock*
  sequence; cause ``FaultNone``).

In independent mode nothing is compared, so only a lock triggers. Mismatches in ``RecDrain``,
``RecClear`` and the first three restore beats are expected (the members differ until their
restored CSR state reaches their reports) and ignored; so is one differing member in
``RecSwReload`` (until the software reload has written its state: *Uncorrectable word*).

*When the hold starts.* The members are held from the cycle after the trigger (``rec_hold_o``,
a flop), except for a trigger in ``RecIdle`` of a triple whose majority stands: one outvoted
member (a first trigger, or a restart while the log replays, below), or RESYNC. The reason is
the software path: a held core may drop a response
that arrives while it is held (unit interfaces, Core), so a triple whose majority was held must
be cleared and restored before it runs again, and a triple with an uncorrectable word cannot be
restored; it keeps its majority's state only if the majority was never held. For such a
trigger, in cycle ``t``:

* the outvoted member is held alone from cycle ``t + 1`` (*Outvoted member*, below): it is
  cleared and restored in any case, and it is not part of the majority;
* the majority is *quiesced* from cycle ``t + 1`` until the end of the check (``quiesce_q``, a
  flop of the controller, 1 in ``RecDrain`` while ``rec_hold_o`` is 0): no new data request of
  the main slot is forwarded to the router (the request waits ungranted, as valid/gnt allows),
  responses of accesses granted before land as usual (in the members and in the log), and the
  withdraw of the main slot is 1, so that a parked blocking read is answered (with its data or
  the retry value, both logged). Fetches go on (the clear kills them). The majority runs, may
  commit, and is never held, so it keeps its state for the software path;
* a register-bus, fabric or hole access (any access outside the scratchpad: the core waits for
  its response however late it comes) that the main slot is granted in the trigger cycle ``t``
  itself (by the router, and not cancelled by the group) is *deferred*; a scratchpad access of
  that cycle answers in cycle ``t + 1``, as the core requires of it, and is forwarded and logged
  as usual. The log forces the deferred access's cancel toward the router in cycle
  ``t`` (late, beside the group's own cancel; the trigger is late too), so that it takes no
  effect anywhere; it creates no log entry, the router's answer to the cancelled access is not
  passed to the group, and the request is kept in the log's deferred register. For the group
  the access stays outstanding. If the group is held before the software path is chosen (a
  clean check, or a second differing member), the log answers the group once it is held and
  the router side has nothing outstanding (a response with data 0, which the held members may
  drop; they are cleared and re-execute the instruction from the backup, whose access is then
  forwarded as usual). If the check finds an uncorrectable word (``RecSwWait``), the deferred
  request is forwarded to the router first (the group's own requests wait ungranted until it
  is granted; it waits while the log is full), logged like any forwarded access, and its
  response is passed to the group: the majority has seen only a long latency, and the access
  is performed once;
* in the cycle the check ends (its last beat) without an uncorrectable word, the group is held
  from the next cycle (``rec_hold_o``); if nothing is outstanding in that cycle (the drain
  condition, below), the next cycle is also ``RecClear``: hold and clear rise together. Otherwise
  the group is held and drains (withdraw on) until nothing is outstanding, then clears in the
  cycle after, as for a pair;
* a second member differing before the end of the check (``group_nomajority``) holds the group
  from the next cycle; the sequence goes on as a held one.

The drain condition of ``RecDrain`` is therefore the same for every sequence: leave to
``RecClear`` in the cycle after the first cycle in which the check is done without an
uncorrectable word and nothing is outstanding, whether ``rec_hold_o`` is already 1 or not. The
backup set is frozen from the trigger in either case. Because the quiesced majority issues no new
access, nothing the drain waits for was issued after the trigger cycle. A replay fault, two
differing members and a restart in the restore beats hold at once (there is no majority to keep:
below, *Uncorrectable word*).

A restart while the log replays whose trigger is one outvoted member (``group_mismatch`` with
DEFER_TRIPLE = 0, or ``core_mismatch[g]``, and no ``group_nomajority``) is a trigger whose
majority stands: the majority is quiesced and goes on replaying (a replayed access is answered
from its entry, nothing is forwarded; a replay fault of the quiesced majority, which has then
left its logged stream, holds the group from the next cycle and makes the sequence a held one),
the outvoted member is held alone, and the group is held only after a clean check. Nothing is
deferred: while the log replays no access reaches the router. The clean check leads, as for a
first trigger, to the clear, the restore and a replay from the head; an uncorrectable word leads
to ``RecSwWait`` with the majority's replay where it stands.

*Retires of the quiesced majority.* From the trigger cycle ``t`` (its report is not accepted) to
the end of the quiesced drain the majority commits instructions whose reports the frozen set
does not take, and with them the ``mem_retire`` of logged accesses. For the rollback that is
right: the instructions run again and their entries answer them. For the software path it is
not: the majority never re-executes them, and their entries would stay at the head of the log
(a full log would then hold every access of the software save ungranted). The log therefore
counts these retires (*skipped retires*: ``slot_report_i[g].mem_retire`` in the trigger cycle of
a trigger whose majority stands and in every quiesced cycle, registered; at most
``ReplayEntries``; not the retire of a report whose own cycle had core ``g`` as a helper:
*Writing*, Helper flag). The count is dropped at every start of a sequence and at every clear,
and is applied in ``RecSwWait``: one retire of the head per cycle in a cycle without an accepted
retire of its own, until the count is 0.

*Outvoted member.* ``rec_member_hold_o[c]`` (a flop per core, reset 0) holds one member of a
triple alone. For core ``c``, member of triple ``g`` (group slot ``g``):

* it is set at the end of a cycle in which ``group_mode[g]`` is triple, ``core_mismatch[c]`` of
  ``dl_hmr`` is 1 (core ``c`` differs from the vote), ``rec_hold_o[g]`` is 0 (no sequence holds
  the group), ``sync_req[g]`` is 0 (no lock: the split-lock state machine holds a locking
  group itself, and its members differ until they are restored) and the controller of slot
  ``g`` is not in ``RecSwReload`` (the clear that starts it keeps every member's registers and
  CSRs, so the formerly outvoted member differs from the vote until the software reload has
  written them, as the members differ in the first restore beats; holding it again would keep
  it from running the reload that makes it agree);
* once set it stays set until the end of a cycle in which ``rec_clear_o[g]`` is 1 (the clear of
  every member: ``RecClear``, or the clear that starts ``RecSwReload``), or the end of a cycle in
  which ``group_mode[g]`` is not triple (the split clears the members itself);
* it is 0 for a core in no active triple.

``dl_cluster`` ORs it into core ``c``'s hold (``hold_i`` and the clock-gate enable) and forces
core ``c``'s ``fetch_rsp_valid`` and ``data_rsp_valid`` to 0 while it is 1: the held member
receives none of the majority's responses, for fetches and accesses it may never have made (its
control flow differs), and sends nothing. The member's outputs go on into the voter; it stays
flagged and in OUTVOTED, so it is never *newly* flagged and does not make the triple lose its
majority; a second member that differs does (``group_nomajority``). The hold of the member is
not visible to ``dl_hmr`` (its ``core_hold_o``, which also drives the debug module's view, is
unchanged). The rule is the same with DEFER_TRIPLE = 1 for an outvoted helper: it is held until
the next sequence clears it (a second differing member, RESYNC), or the group is split. An
outvoted main core is never left held: ``core_mismatch[g]`` starts the sequence at once,
whatever the policy. The reason is the split-lock exit (*Redundancy unit*, Split-lock, Exit): it
clears every helper, which then boots and reloads its own saved frame, so an outvoted helper
leaves the group with its own state as every helper does; but it continues the main core
without a clear, so an outvoted main core held alone would run on from its held state, diverged
from the vote and with responses dropped. With the main core re-synchronized at once, the
exit of a triple with DEFER_TRIPLE = 1 always finds the main core in the majority. (An exit
accepted in the cycle in which a member first differs, before the sequence has started, is
applied by the split-lock state machine only once that sequence has released the group:
*Redundancy unit*, Split-lock, Exit.)

*Second mismatch* (``FaultRecoveryAgain``, or ``FaultReplay`` when a replay fault alone is the
trigger): a trigger in restore beats 3 .. 15, or after the release while the log is still
replaying (a mismatch or a replay fault). The sequence restarts
at ``RecDrain`` from the set as it is: frozen since the first trigger (restore phase), or
updated only by reports checked since the release (replay phase); the log's replay pointer goes
back to its head at the next release. A restart counter allows ``MaxRestarts = 3`` restarts
per recovery; the fourth second mismatch goes to ``RecHeld`` (logged with the same code), also
when its trigger is one outvoted member: four mismatches within one recovery point to a fault
that recurs (a member that differs every time it runs), which another sequence would not cure.
A restart is held at once, except one while the log replays whose trigger leaves the majority
standing (above). GROUP_STATE.RESTARTS counts the restarts this recovery has performed: it
stays at 3 when the fourth second mismatch holds the group, since that mismatch starts no
sequence (the fault log has its event, and STATE reads ``RecHeld``). GROUP_CAUSE.CODE is the code
of the trigger that started the last sequence, restarts included: ``FaultRecoveryAgain`` after a
restart by a mismatch, ``FaultReplay`` after a restart by a replay fault alone; the held state
at the limit starts no sequence and leaves it unchanged (``FaultRecoveryAgain`` or
``FaultReplay`` of the third restart). The first trigger's code is in the fault log, with the
redundancy unit's event of the mismatch.

Uncorrectable word (found in ``RecDrain``, before any clear), logged ``FaultBackupUncorr``:

* triple whose majority was never held (above): ``RecSwWait``. The quiesce ends and the
  majority runs on with its voted outputs (it is intact; the set is not); the outvoted member
  stays held until the clear that starts ``RecSwReload``; the reports are accepted again (so
  that the log retires, with the skipped retires, above). ``sw_recovery_irq_o[g]`` (level, to the
  group's main logical core, platform bit ``IrqPlatRecovery`` through ``dl_event``) asks the
  group to unload its state to its stack and write the stack pointer to SP[g] (page
  ``PageHmr``); once it has written SP[g] and sleeps in WFI with nothing outstanding, every
  member is cleared (``RecSwReload``, the log flushed), the members boot from the main
  core's boot address, the boot code sees SP[g] non-zero, reloads the state (every register, and
  every writable CSR of ``dl_csr_state_t``, counters included, so that the members agree) and
  writes 0 to SP[g], which ends the recovery (``RecIdle``; OUTVOTED cleared, group event). The
  uncorrectable words heal as the reload rewrites them (every CSR and PC word is rewritten every
  cycle). In ``RecSwReload`` one member differing from the vote is expected and starts nothing:
  the outvoted member never took the interrupt, so its ``mepc``, ``mstatus``, trap CSRs and
  counters, and its registers, differ after the clear until the reload writes them; it is not
  held again (*Outvoted member*), and the controller evaluates no trigger outside ``RecIdle``.
  Two differing members lead to ``RecHeld`` (below). The reload's store of 0 to SP[g] is
  therefore its last state write: every register and every CSR of ``dl_csr_state_t``,
  ``mepc`` and ``mstatus`` included (the privilege comes back with the ``mret`` that follows,
  which all members execute from the same ``mstatus``), is written before that store in
  program order. A member that still differs in the cycle after the release is newly
  outvoted by the idle controller and re-synchronized by rollback, like any outvote. The main
  slot's interrupts and debug halt requests are masked in ``RecSwReload`` (``irq_mask_o[g]``):
  after the clear the members' ``mstatus.MIE`` and ``mie`` differ until the reload writes
  them, and an interrupt taken by one member alone would make it diverge; the reload leaves
  ``mstatus.MIE`` = 0 until its ``mret``, so a pending interrupt is taken after it;
* triple whose majority stands after a restart while the log replays (one outvoted member,
  above): ``RecSwWait`` as well; the majority continues its replay, and the software path starts
  once it has reached its last logged access (the interrupt ``IrqPlatRecovery`` is masked while
  the log replays, like every interrupt of the main slot);
* ``RecHeld`` otherwise; the group stays held until it is split (the log is then flushed). In
  each of these cases no running copy of the state is known to be good, so there is nothing the
  software path could save:

  * a pair: its two copies differed, and nothing tells which one is right;
  * two differing members of a triple (``group_nomajority``, at the first trigger or during
    the sequence): no two members agree, and the members were held from the next cycle, so they
    may have dropped responses and cannot run on;
  * a restart in the restore beats: every member was cleared and is partly restored from the
    set, which is now found uncorrectable; the set was the only copy;
  * a restart by a replay fault (the voted stream re-executed from the restored state differs
    from its own logged accesses): the running state derives from the set and does not
    reproduce what left the group, so it is not trusted;
* lock sequence: the lock is aborted (*Redundancy unit*, Split-lock).

Correctable words found by the check are logged once per check as ``FaultBackupCorr`` (when
the same check also finds an uncorrectable word, only ``FaultBackupUncorr`` is logged; both
counts are kept). Two members of a triple differing during ``RecSwWait`` or ``RecSwReload``
lead to ``RecHeld`` (``FaultRecoveryAgain``), held from the next cycle; so does a replay fault in
``RecSwWait`` (``FaultReplay``: the majority, still replaying after a restart, has left its
logged stream, and nothing would be forwarded for it again, so its software save could not
complete).

Cycle budget
~~~~~~~~~~~~

Mismatch in cycle 0, no access outstanding, dual or triple mode (the target: at most 30 cycles
from the mismatch to the first resumed fetch):

=========  ============================================================================
cycle      event
=========  ============================================================================
0          mismatch (``group_mismatch`` late in the cycle); report of cycle 0 not accepted;
           controller to ``RecDrain``; ``dl_hmr`` holds a pair from cycle 1 by itself
1          hold of every member (``rec_hold_o``, a flop); check beat 0; the response of
           a request granted (and cancelled) in cycle 0 arrives
2 .. 6     check beats 1 .. 5; drain done from cycle 2 (outstanding 0)
7          ``RecClear``: clear of every member, fetch kill at the main slot's L0
8          restore beat 0: x1, x2, CSR state, PC
9 .. 23    restore beats 1 .. 15 (x3 .. x31); ``group_release`` in cycle 23
24         hold low: the core's restore release registers its redirect
25         redirect into the front end (fetch flush)
26         first fetch request at the restored PC leaves the main slot
=========  ============================================================================

26 cycles, 4 cycles of margin. Each outstanding access adds its response time to cycles 1 .. 6
only where it exceeds them. A lock sequence takes the same 25 cycles from its request to the
release, plus one cycle from the lock to the request (*Redundancy unit*, Split-lock budget).
With the core that redirects its front end to the restored PC while still held (unit
interfaces, Core), cycles 24 and 25 disappear: the first fetch leaves in cycle 24.

A triple with one outvoted member (or RESYNC) is held only after its check (above), and reaches the
same cycles: the outvoted member is held from cycle 1; the majority is quiesced in cycles 1 .. 6;
the check ends in cycle 6 with nothing outstanding, so cycle 7 is ``RecClear`` with the hold of
every member rising in the same cycle; the restore beats are in cycles 8 .. 23 and the first fetch
leaves in cycle 26, or 24 with the core that redirects while held. When the main slot was granted an
access outside the scratchpad in cycle 0 (deferred, above: the router answers the cancelled access
in cycle 1, locally), the group is held from cycle 7, the log answers the deferred access in cycle
7, nothing is outstanding from cycle 8, the clear is in cycle 9 and every later event two cycles
later: the first fetch in cycle 26 with the core that redirects while held. Without the deferral
such an access (an uncached fabric read, say) would keep the drain waiting for its whole response
time. Measured by ``make perf_top_recovery`` (top-level tests ``top_rec_latency_pair`` and
``top_rec_latency_triple``, *Known issues* and the README carry the figures).

Outputs to the cores and to ``dl_hmr``
--------------------------------------

Membership: group slot ``g`` in dual mode has members ``g`` and ``g + N/2``, in triple mode
``g``, ``g + N/3``, ``g + 2N/3`` (from ``group_mode[g]``, constants per mode). ``restore_valid[c]``
and ``restore[c]`` of core ``c`` are those of the group slot whose active group contains ``c``; an
independent core is never restored.

=========================  ====  ========  ==========================================================
port                       dir   width     meaning
=========================  ====  ========  ==========================================================
``group_mode_i``           in    G         ``dl_hmr`` ``group_mode_o``
``core_helper_i``          in    N         ``dl_hmr`` ``core_helper_o``
``group_mismatch_i``       in    G         outputs of group slot ``g`` differ (late)
``core_mismatch_i``        in    N         ``dl_hmr`` ``core_mismatch_o``: core ``c`` differs
                                           (triple: from the vote; late, into the member
                                           hold's flop and, for main core ``g``, the
                                           controller's trigger, like ``group_mismatch_i``)
``group_nomajority_i``     in    G         triple with two differing members (late)
``sync_req_i``             in    G         lock of a new group (level until ``group_release_o``)
``sp_write_i``             in    N         SP register ``i`` written by the requester ``i``
``sp_write_zero_i``        in    N         ... with the value 0
``slot_report_i``          in    G         ``slot_out[g].backup``
``slot_sleep_i``           in    G         ``slot_out[g].sleep && !slot_out[g].wake`` (software
                                           reload: the group sleeps; while the log replays: a
                                           replay fault)
``grp_*``, ``rtr_*``       both  G         main slot data ports: ``grp_`` the redundancy unit's
                                           slot side (``req_valid``, ``req``, ``gnt``,
                                           ``cancel``, ``rsp_valid``, ``rsp``), ``rtr_`` the
                                           slot's ``dl_data_router``
``rec_hold_o``             out   G         hold every member (flop)
``rec_member_hold_o``      out   N         hold core ``c`` alone and give it no response: the
                                           outvoted member of a triple (flop, *Outvoted
                                           member*)
``rec_clear_o``            out   G         synchronous clear of every member (flop, one cycle)
``group_release_o``        out   G         sequence ends: last restore beat, the end of
                                           ``RecSwReload``; ``dl_hmr`` ends its held state, clears
                                           OUTVOTED, pulses reservation clears and the group event
``rec_busy_o``             out   G         controller not idle (``dl_hmr`` suppresses its mismatch
                                           events and held set; mode requests wait)
``sync_fail_o``            out   G         lock sequence found an uncorrectable word (pulse)
``rec_held_o``             out   G         ``RecHeld``
``rec_event_valid_o``      out   G         fault event for ``dl_hmr``'s log and the fault output
``rec_event_o``            out   G         ``dl_hmr_pkg::fault_event_t``
``restore_valid_o``        out   N         restore port of each core
``restore_o``              out   N         ``dl_restore_t``
``rec_withdraw_o``         out   N         withdraw of core slot ``s`` (main slots in
                                           ``RecDrain`` and ``RecHeld``)
``irq_mask_o``             out   N         mask the slot's interrupts and debug halt (replaying,
                                           ``RecSwReload``)
``sw_recovery_irq_o``      out   N         software re-synchronization request to main core ``g``
``irq_host_o``             out   1         host interrupt (``HostIrqRecovery``)
=========================  ====  ========  ==========================================================

Registers (page ``PageRecovery``, 0x1020_2000)
----------------------------------------------

Module ``dl_recovery_regs``. Request valid/ready, response one cycle after acceptance; a write
takes effect in the cycle after it is accepted; offsets without a register answer err; writes to
read-only registers are ignored; ``try_only`` is ignored. Arrays are indexed by group slot ``g <
N/2`` (offsets of absent group slots answer err).

======  ==================  ======  ===========  ================================================
offset  name                access  reset        fields
======  ==================  ======  ===========  ================================================
0x000   ID                  RO      444C_5252    "DLRR"
0x004   CONFIG              RO      build        [3:0] group slots (backup sets), [7:4] replay
                                                 entries, [15:8] backup words per set (82),
                                                 [20:16] check lanes (16), [27:24] check beats
0x008   POLICY              RW      0            [0] DEFER_TRIPLE: a triple with one outvoted
                                                 helper is not re-synchronized at once (only on
                                                 two differing members or RESYNC); the helper
                                                 stays held meanwhile. An outvoted main core is
                                                 re-synchronized at once
0x00C   IRQ_ENABLE          RW      0            [0] uncorrectable backup word, [1] recovery
                                                 completed: ``irq_host_o`` = OR over g of
                                                 STATUS bits AND their enable
0x010   GROUP_STATE[g]      RO      0            at 0x010 + 4g. [2:0] STATE (``rec_state_e``),
                                                 [4] REPLAYING, [11:8] log entries,
                                                 [13:12] RESTARTS: restarts performed in this
                                                 recovery (0 .. 3; stays 3 when the limit holds
                                                 the group),
                                                 [16] SW_RECOVERY (``sw_recovery_irq_o[g]``)
0x020   GROUP_CAUSE[g]      RO      0            at 0x020 + 4g. [3:0] CODE: code of the trigger
                                                 that started the last sequence, a restart
                                                 included (``dl_fault_e``: FaultRecoveryAgain or
                                                 FaultReplay after a restart; 0 for a lock or
                                                 RESYNC), [4] LOCK: the last sequence was a
                                                 lock, [31:16] sequences completed (wraps)
0x030   CORR_COUNT[g]       RW      0            at 0x030 + 4g. [15:0] words corrected by the
                                                 checks (saturates); any write clears it
0x040   UNCORR_COUNT[g]     RW      0            at 0x040 + 4g. [15:0] uncorrectable words
                                                 found (saturates); any write clears it
0x050   RESYNC              WO      0            write bit g = 1: re-synchronize triple g now
                                                 (ignored unless triple g is active, idle and
                                                 not replaying); reads 0
0x054   STATUS              RW1C    0            [g] DONE: a sequence of group slot g completed;
                                                 [8 + g] UNCORR: an uncorrectable word was
                                                 found; write 1 clears
======  ==================  ======  ===========  ================================================

Fault codes
-----------

``dl_recovery`` logs through ``dl_hmr``'s fault log (one event source per group slot) and so sets
the group slot's fault output and, with the redundancy unit's IRQ_ENABLE, its host interrupt:

======================  ==================================================================
code                    when
======================  ==================================================================
``FaultBackupCorr``     a check corrected at least one word (once per check)
``FaultBackupUncorr``   a check found an uncorrectable word
``FaultReplay``         a re-executed access differed from its entry, the main slot slept
                        while entries remained to replay, or the replay watchdog expired
``FaultRecoveryAgain``  a second mismatch (above); also the restart limit (then ``RecHeld``)
======================  ==================================================================

The core field of these events is the main core ``g``, MEMBERS is 0.

Assertions
----------

At the end of the modules (Verilator, ``--assert``): a restore write only while its core is held
and cleared since the sequence began (``restore_valid_o[c] |-> core held``); the clear comes
with the hold; no report is written while the controller is not idle or replaying; no report
whose own cycle had its core as a helper is written, retired or counted as a skipped retire; a
retire only of an entry with its response; no create while the log is full or replaying; a router
response only with the response FIFO not empty; nothing forwarded while replaying; the replay
response comes exactly one cycle after the replay grant; the controller state is one of the
encoded states; the drain ends with no outstanding access; ``rec_hold_o`` is high from the cycle
after a trigger until the release (sequence states ``RecDrain`` .. ``RecRestore``), except while
the majority is quiesced; nothing is forwarded while quiesced; quiesce only in ``RecDrain``
without the hold; a member hold only for a core of an active triple, and never for two members
of a triple at once unless the group is held too; an access is deferred only in a trigger cycle
(the controller then quiesces), the deferred answer only while held, the re-issue only in
``RecSwWait``; a skipped retire only of a non-empty log.

Integration in the cluster
--------------------------

``dl_cluster`` instantiates the unit once (``u_recovery``) on the ungated core clock:

* the main slots' ``slot_out[g].backup``, ``sleep`` and ``wake`` feed the backup sets and the
  software-reload condition; ``group_mode``, ``core_helper``, ``group_mismatch`` come from
  ``dl_hmr``;
* the data port of main slot ``g`` passes the replay log: ``slot_out[g].data_req*`` and
  ``data_cancel`` enter it, ``slot_in[g].data_gnt`` and ``data_rsp*`` leave it, and the slot's
  ``dl_data_router`` sits behind it; the other slots connect their routers directly;
* ``rec_member_hold[c]`` is ORed into core ``c``'s hold (``hold_i`` and its clock-gate enable)
  and forces its ``fetch_rsp_valid_i`` and ``data_rsp_valid_i`` to 0 (*Outvoted member*);
  ``core_mismatch`` of ``dl_hmr`` feeds ``core_mismatch_i``;
* ``restore_valid`` / ``restore`` drive every core's restore port; ``group_release`` drives
  ``dl_hmr`` ``group_release_i``; ``rec_irq_host`` is host-interrupt source ``HostIrqRecovery``
  of cluster control; the page ``PageRecovery`` is present on the register crossbar;
* ``rec_sw_irq[c]`` enters the slot's platform interrupt bit ``IrqPlatRecovery`` directly until
  the event unit exists, and ``rec_irq_mask[c]`` masks the slot's interrupts while its log
  replays (the debug module's halt request is to be masked the same way once it exists);
* ``rec_withdraw`` enters ``reg_withdraw`` (``rec_withdraw[s] | slot_out[s].wake`` for core
  slots), the withdraw input of every parking target: today ``dl_wq`` (blocking pop); the event
  unit's barrier and event waits once it exists.

``dl_hmr``'s recovery inputs (``rec_hold_i``, ``rec_clear_i``, ``rec_busy_i``, ``rec_held_i``,
``sync_fail_i``, ``group_release_i``, ``rec_event_valid_i``, ``rec_event_i``) and its outputs
``group_nomajority_o``, ``sync_req_o``, ``sp_write_o`` and ``sp_write_zero_o`` are connected one
to one to the ports of the table above; the helper interrupt of ``dl_hmr`` and the
software-recovery request share the slot's platform interrupt bits until the event unit
exists.

What was run
------------

``make lint-dl_recovery_lint.0 lint-dl_recovery_lint.1 elab-dl_recovery_lint.0
elab-dl_recovery_lint.1 lint-dl_cluster_lint.0 lint-dl_cluster_lint.1`` and
``elab-dl_cluster_lint.0 elab-dl_cluster_lint.1`` are clean.

``make test_recovery_directed test_recovery_directed_bm`` (``dv/recovery/tb_recovery.sv``, the unit
alone, group slot 0, written from this document) pass: a pair mismatch with one corrected register
word and one corrected CSR word (hold, clear and restore beats in the cycles of the budget above,
every restored word equal to the bench's copy of the accepted reports and not to the frozen cycles'
reports, release, CORR_COUNT, GROUP_CAUSE, STATUS, FaultBackupCorr); a pair with an uncorrectable
word (held, FaultBackupUncorr, UNCORR_COUNT and STATUS, left by the split); a triple outvote (the
outvoted member held alone from cycle 1 to the clear, the majority quiesced in cycles 1 .. 6: an
access presented then is neither forwarded nor granted, withdraw high; an uncached store granted in
cycle 0 deferred: cancelled toward the router, the router's answer not passed on, answered with
data 0 once the group is held in cycle 7, clear in cycle 9, three members restored); a triple with
an uncorrectable word (majority never held, quiesced until cycle 6; an uncached read of cycle 0
deferred, forwarded again uncancelled in cycle 7 and answered with its own data in cycle 8, the
group's next access waiting until cycle 8; the outvoted member held until the clear of the
software reload, the interrupt from cycle 7 until SP[0] is written, one clear cycle with the hold
once the group sleeps, the member not held again in the reload while it still differs, the
group's interrupts masked from that clear to the release, one release when SP[0] is written 0);
a rollback over a logged store
(answered from the log with its first response, not forwarded, interrupts masked while replaying,
the next access forwarded), the retire of two entries by ``mem_retire``, and a differing re-executed
access (FaultReplay, restart, then answered from the log); a lock sequence (cause LOCK, the request
ended by the release) and a lock whose check finds an uncorrectable word (one ``sync_fail_o`` in
cycle 7, no clear); second mismatches in restore beat 5 (restart from the drain with the restart
count, the fourth one held, FaultRecoveryAgain each time); an access outstanding for 12 cycles at
the mismatch (withdraw high in every drain cycle, clear two cycles after the response, the response
replayed after the rollback); a cancelled replay grant (answered, no entry consumed). The bench was
checked against two deliberate RTL faults (in-place correction disabled, replay answer taken from
the router), which it reported, and against a controller that never quiesces (reported by the bench
and by the controller's assertion), and against a log that defers nothing (reported).
Also covered: with DEFER_TRIPLE an outvoted helper starts
nothing, is held alone and its reports are taken, two members without a majority start a sequence
held from the next cycle; RESYNC re-synchronizes an idle triple like an outvote (quiesced, cause 0);
a full log holds the fifth access ungranted until a retire has been written. Added with the
rules of *WFI during the replay*, the replay-phase restart and the outvoted main core (each
expected value from the sections above): a main slot that sleeps while an entry remains to
replay keeps its interrupts masked, is not forwarded from the next cycle, restarts held in the
cycle after (FaultReplay, GROUP_CAUSE FaultReplay, RESTARTS 1) and is answered from the log
after the restart; with DEFER_TRIPLE = 1 an outvoted main core starts the sequence at once
(quiesced, held and cleared in cycle 7, cause FaultTripleOutvote) while an outvoted helper is
still only held alone (and released by the split); a restart while the log replays by one
outvoted helper quiesces the majority, which is answered from the log for its replayed access
and not granted a new one, holds and clears in cycle 7 after the clean check
(FaultRecoveryAgain, RESTARTS 1) and replays from the head after the release; the same restart
with an uncorrectable word takes the software path with the majority never held, and the four
retires it committed while quiesced are applied one per cycle from cycle 7, so that its access
waiting at the full log is forwarded in cycle 8; the replay watchdog restarts a replay that gets
no grant for ``ReplayTimeout`` cycles (FaultReplay); a quiesced triple whose second member
differs in cycle 3 of an uncorrectable check is held from cycle 4 and stays held (no software
interrupt); the same software path with the majority still replaying in ``RecSwWait``: a
differing replayed access in cycle 8 is FaultReplay and holds the group from cycle 10 (the
interrupt falls with it); at the restart limit RESTARTS reads 3 and GROUP_CAUSE
FaultRecoveryAgain. Each rule added here was checked against a one-line fault of the RTL that
undoes it (no fault on a sleep, no quiesce on a replay-phase restart, no skipped retire applied,
no trigger on the outvoted main core, no wait or no later application of the split-lock exit, no
hold on a replay fault in ``RecSwWait``), each reported by the bench. Not
covered by it: helper cores' invalid words, group slots other than 0.

``make test_recovery_exit test_recovery_exit_bm`` (``dv/recovery/tb_recovery_exit.sv``,
``dl_hmr_splitlock`` alone, triple 0, the recovery unit's busy and release driven by the bench,
written from *Redundancy unit*, Mode requests, case 10, and Split-lock, Exit) pass: an exit
without a mismatch is applied in its acceptance cycle (helpers cleared, independent from the next
cycle); an exit in a mismatch cycle waits in EXIT and is applied in the next cycle when no
sequence has started, or in the release cycle of the sequence that has; a pending exit waits
while the mismatch input repeats and is applied in the first cycle without it.

At the top level (test plan, *Rapid recovery and split-lock*; ``dv/top/tests_recovery.mk``, against
the recovery model), at flow-offload:
rec_pair_out, rec_pair_rf, rec_pair_pipe, rec_triple_out, rec_triple_rf, rec_triple_pipe,
rec_pair_backup(_s2), rec_triple_backup(_s2), rec_second_fault, rec_lrsc, rec_fetch_diverge,
rec_wq_pop, rec_pair_indep, rec_latency_pair, rec_latency_triple, sl_mode_switch_triple,
sl_mode_switch_pair, upset_triple, upset_pair; at board-mgmt the ``_bm`` tests of the same file and
upset_triple_bm, upset_pair_bm: all passed (rec_triple_pipe and rec_lrsc_triple_bm again after
the top-level bench's pipeline upset also hits the core's data request register, which holds a
copy of the access in MEM). In
rec_wq_pop_triple_bm the quiesced majority commits its load of the retry value before each of the
three rollbacks (above); the test bench's count of the accesses that left the slot takes back, at a
rollback, the memory commits outside Spike's trace made after the rollback point, and finds one log
entry (the pop) at each release.
``make perf_top_recovery``: dual 24 cycles worst and mean over 8 recoveries, triple 26 worst, mean
24.2 over 8 (one recovery whose main slot was granted an uncached access in the mismatch cycle
takes the deferral's two cycles).

Run again with the rules of *WFI during the replay*, the restart while the log replays, the
outvoted main core and the split-lock exit in a mismatch cycle, twice (the second time also with
the hold on a replay fault in ``RecSwWait``, the unit as committed), with the same results each
time: every ``top_rec_*``,
``top_upset_*``, ``top_sl_*``, ``top_hmr_modes*``, ``top_debug_held*`` and ``top_group*`` test
(43, both presets) passed except ``top_sl_barrier_dma_bm``, a listed failure (*Known issues*:
back to independent 221 cycles at board-mgmt); ``make perf_top_recovery`` gave the same figures
as above (dual 24 worst and mean, triple 26 worst, mean 24.2). These tests do not aim at the
new rules (*Known issues*, ``dl_recovery``); their runs show the behaviour they check unchanged.

Run with the software reload's rules (no member hold in ``RecSwReload``, interrupts masked
there; ``resync.S`` writing ``mepc`` and ``mstatus`` before its zero store): ``make
test_recovery_directed test_recovery_directed_bm test_recovery_exit test_recovery_exit_bm``
pass (the directed bench on seeds 1 to 40 at both presets, and built with ``--coverage-line
--coverage-user`` on seeds 1 to 10 and 1 to 6); at flow-offload ``top_rec_latency_pair``,
``top_rec_latency_triple``, ``top_rec_sw_restart``, ``top_rec_triple_backup(_s2)``,
``top_rec_resync``, ``top_rec_defer``, ``top_rec_triple_out``, ``top_rec_second_fault``,
``top_rec_pair_out``, ``top_rec_wq_pop``, ``top_rec_lrsc``, ``top_rec_replay_fault``,
``top_rec_backup_rf``, ``top_rec_backup_idle``, ``top_rec_pair_backup``, ``top_rec_held_split``,
``top_rec_wfi_replay``, ``top_rec_defer_exit``, ``top_rec_defer_exit_main``,
``top_rec_pair_indep``, ``top_rec_triple_rf``, ``top_rec_triple_pipe`` and
``top_rec_fetch_diverge`` pass, and ``make
perf_top_recovery`` gives the figures above (dual 24 worst and mean, triple 26 worst, mean
24.2). ``top_rec_software*`` fail against the recovery controller model, which still holds
the member in the reload (*Known issues*, Failing tests); with that model rule changed as
above, in a local build, all four (``top_rec_software``, ``top_rec_software_defer`` and their
``_bm`` forms) pass. At board-mgmt ``top_rec_sw_restart_bm``, ``top_rec_triple_backup2_bm``,
``top_rec_resync_bm``, ``top_rec_defer_bm`` and ``top_sl_mode_switch_triple_bm`` (343 and 198
cycles) pass; at flow-offload ``top_sl_mode_switch_triple``, ``top_sl_mode_switch_pair``,
``top_sl_barrier_dma``, ``top_rec_pair_rf``, ``top_rec_pair_pipe`` and
``top_rec_pair_backup_s2`` pass too (``sw/boot.S`` is unchanged, so the split-lock routines
have not moved). Every other test of ``dv/top/tests_recovery.mk`` at board-mgmt passes as
well, except the two listed failures ``top_rec_defer_exit_bm`` and ``top_sl_barrier_dma_bm``
(*Known issues*), which fail as listed: every test of that file was run with these rules.

Run with the helper flag of the report's own cycle (*Writing*, Helper flag): ``make
lint-dl_recovery_lint.0 lint-dl_recovery_lint.1 elab-dl_recovery_lint.0
elab-dl_recovery_lint.1`` are clean (elaboration 11,142 cells and 810 flip-flop cells at
flow-offload, 3,789 and 277 at board-mgmt); ``make test_recovery_directed
test_recovery_directed_bm test_recovery_exit test_recovery_exit_bm`` pass (4,325 and 68 checks
at each preset, no error). The directed bench keeps every helper flag at 0, so it does not reach
either edge of the rule. ``make test_hmr_splitlock test_hmr_splitlock_bm`` pass (229 and 201
checks). At flow-offload ``top_sl_mode_switch_triple`` (276 and 165 cycles),
``top_sl_mode_switch_pair`` (246 and 155), ``top_sl_barrier_dma`` (268 and 147),
``top_rec_held_split``, ``top_rec_defer_exit``, ``top_upset_two`` and ``top_rec_pair_out``
pass. They passed before the rule as well: they show the behaviour they check unchanged, and
none of them is written for the edges of the rule.

``make BUILD=build-rectriple synth-dl_recovery`` (flow-offload, slow corner, before placement,
with the outvoted member's hold, the quiesce and the deferral): 154,752 cells, 20,076 um2, 16,794
flip-flops, worst setup slack +488.4 ps at 2.5 ns (input ``group_mode_i`` to ``group_release_o``,
12 levels), worst register-to-register slack +699.0 ps (a check beat through a decoder into
UNCORR_COUNT), no failing endpoint (*Implementation*, Results).

``make synth-dl_recovery`` again with the rules of *WFI during the replay*, the restart while
the log replays, the skipped retires, the outvoted main core and the hold on a replay fault in
``RecSwWait`` (same recipe, the unit as committed): 153,715 cells, 20,004.1 um2, 16,800
flip-flops, worst setup slack +396.0 ps (input ``group_mode_i`` to ``rtr_cancel_o``, 15 levels:
the trigger of a triple whose majority stands, which now includes a restart while the log
replays and the outvoted main core, into the deferral's cancel toward the router), worst
register-to-register slack +662.5 ps (a check beat into UNCORR_COUNT), no failing endpoint;
report ``build/syn/dl_recovery/report.txt`` of that run (an earlier run, without
the hold on a replay fault in ``RecSwWait``, gave +437.9 ps on the same path). *Implementation*,
Results, gives this run.

``make SYN_THREADS=1 synth-dl_recovery`` with the software reload's rules (no member hold and
interrupts masked in ``RecSwReload``; same recipe, the unit as committed; a first run was ended
from outside before it finished, the second ran to its end on the loaded machine): 152,780
cells, 19,863.5 um2, 16,800 flip-flops, worst setup slack +392.8 ps (input
``group_nomajority_i`` to ``rtr_cancel_o``, 16 levels: the trigger of a triple into the
deferral's cancel toward the router, as before), worst register-to-register slack +664.5 ps (a
check beat into CORR_COUNT), no failing endpoint; report ``build/syn/dl_recovery/report.txt``.
The change adds one compare of the controller's state flop with ``RecSwReload`` to the next
state of each member-hold flop and ORs it into ``irq_mask_o``; neither is on the worst paths.
*Implementation*, Results, still gives the run before it (+396.0 ps).
