Redundancy unit (``dl_hmr``) microarchitecture
==============================================

``dl_hmr`` sits between the cores and their core slots. It sets the mode of each group of two or
three cores, fans the main slot's inputs out to every member of a group, combines the members'
outputs (bitwise majority in triple mode, a checker that gates the pair's outputs in dual mode),
keeps a fault log and drives the per-group fault outputs and the host interrupt. The scheme
follows the reference paper on hybrid modular redundancy in RISC-V clusters (sections "Hybrid
Modular Redundancy Block", "Split-Lock Mechanism" and "Fault Recovery"): the cores are not
modified, every input and output of a core passes through the unit, and a group behaves as one
logical core whose identity is its main core.

This document covers the grouping datapath (mode registers, fan-out, voters, checkers, the held
state of a mismatching group), the split-lock state machines that form and split groups of
running cores (*Split-lock*: entry, exit, helper interrupts, per-ID stack-pointer registers,
synchronous clear), the fault log, and its place in the cluster (*Integration in the
cluster*). The recovery sequence itself (drain, check, clear, restore, release, replay) and the
backup sets belong to the rapid recovery unit (*Rapid recovery unit*); ``dl_hmr`` takes its hold,
clear and release requests and logs its fault events.

File list: ``rtl/hmr/hmr.f`` (includes ``rtl/pkg/pkg.f`` and ``rtl/common/common.f``). Lint
wrapper: ``lint/dl_hmr_lint.sv``.

=====================  =========================================================================
file                   function
=====================  =========================================================================
dl_hmr_pkg             core output and input bundles, register offsets, fault-log entry, group
                       membership functions
dl_hmr                 top: split-lock state machine, triple and pair per group slot,
                       registered selects (group decode), mismatch flags, registered compare
                       flags, fault events; assertions
dl_hmr_slot_out        slot output stage: per slot the one-hot select of the own core, the
                       pair's checked or the triple's voted bundle, the registered pass terms,
                       the request gate, the forced fetch kill and the gating of a cleared
                       core's slot
dl_hmr_core_state      per-core state: registered hold and clear, the hold and clear gates with
                       their membership flops, started, returning, outstanding data accesses of
                       each slot, the meeting condition, reservation clears
dl_hmr_triple          one triple: majority voter, OUTVOTED mask, two-member detection, output
                       gating, held state
dl_hmr_pair            one pair: full check, output gating, held state
dl_hmr_fanout          input fan-out: each core takes its own slot's bundle or its group's main
                       slot's bundle
dl_hmr_voter           bitwise majority of three vectors with a mismatch flag per input
dl_hmr_checker         bitwise compare of two vectors
dl_hmr_req_gate        data request valid of a main slot from the members' valids and the pass
                       terms (kept as a module of its own in synthesis)
dl_hmr_hold_gate       hold or clear of a core from its own flops and its groups' flops (kept
                       as a module of its own in synthesis)
dl_hmr_regs            register target (page ``PageHmr``): mode requests with overlap
                       rejection, split-lock status, per-ID stack-pointer registers, fault-log
                       access, fault-output clear, interrupt enables
dl_hmr_splitlock       split-lock state machine of one group slot: entry, lock, abort, exit,
                       helper interrupts, saved flags, clears of returning helpers
dl_hmr_fault_log       event capture per group slot and per recovery source, log FIFO with
                       cycle stamps, fault outputs, host interrupt
=====================  =========================================================================

Groups
------

For ``N = NumCores`` cores (architecture, Grouping and split-lock):

* pair ``k = (k, k + N/2)`` for ``k < N/2``;
* triple ``k = (k, k + N/3, k + 2N/3)`` for ``k < N/3``.

The lowest core of a group is its *main core*; the others are *helpers*. The main core's index is
the group's logical core ID and its *group slot*: pair ``k`` and triple ``k`` both use group slot
``k``, so there are ``N/2`` group slots. Flow-offload (6 cores): pairs (0,3) (1,4) (2,5), triples
(0,2,4) (1,3,5), group slots 0..2. Board-mgmt (3 cores): pair (0,1), triple (0,1,2), group slot 0;
core 2 belongs to no pair.

Pairs never overlap pairs and triples never overlap triples, so an overlap is always between a pair
and a triple. At both shipped configurations every pair overlaps every triple that shares one of
its cores (flow-offload: any active triple blocks every pair that contains one of its cores).

Ports
-----

Parameters:

=====================  ======================================  =================================
parameter              default                                 meaning
=====================  ======================================  =================================
``Cfg``                ``dl_pkg::DlCfgFlowOffload``            configuration (``NumCores``)
``core_out_t``         ``dl_hmr_pkg::core_out_t``              bundle of a core's outputs
``core_in_t``          ``dl_hmr_pkg::core_in_t``               bundle of a core's slot-side
                                                               inputs
``reg_req_t``          ``dl_pkg::dl_reg_req_t``                register-bus request
``reg_rsp_t``          ``dl_pkg::dl_reg_rsp_t``                register-bus response
``FaultLogDepth``      8                                       fault-log entries (2 to 16)
=====================  ======================================  =================================

``core_out_t`` must have the fields of ``dl_hmr_pkg::core_out_t`` listed below (the unit reads
``fetch_req_valid``, ``fetch_kill``, ``icache_flush``, ``data_req_valid``, ``data_req``,
``data_cancel``, ``dbg_reg_req_ready`` and ``dbg_reg_rsp_valid`` by name and compares the whole
bundle); ``core_in_t`` is passed through whole.

The bundles (``dl_hmr_pkg``), one field per ``dl_core`` port of the unit interfaces document:

``core_out_t``, every ``dl_core`` output except the commit trace (verification only, not
compared):

=======================  ==========================  ===========================================
field                    type                        ``dl_core`` port
=======================  ==========================  ===========================================
``fetch_req_valid``      logic                       ``fetch_req_valid_o``
``fetch_req``            ``dl_fetch_req_t``          ``fetch_req_o``
``fetch_kill``           logic                       ``fetch_kill_o``
``icache_flush``         logic                       ``icache_flush_o``
``data_req_valid``       logic                       ``data_req_valid_o``
``data_req``             ``dl_data_req_t``           ``data_req_o``
``data_cancel``          logic                       ``data_cancel_o``
``debug_halted``         logic                       ``debug_halted_o``
``dbg_reg_req_ready``    logic                       ``dbg_reg_req_ready_o``
``dbg_reg_rsp_valid``    logic                       ``dbg_reg_rsp_valid_o``
``dbg_reg_rsp``          ``dl_dbg_reg_rsp_t``        ``dbg_reg_rsp_o``
``backup``               ``dl_backup_t``             ``backup_o``
``sleep``                logic                       ``sleep_o``
``wake``                 logic                       ``wake_o``
=======================  ==========================  ===========================================

``core_in_t``, every ``dl_core`` input that comes from the slot side:

=======================  ==========================  ===========================================
field                    type                        ``dl_core`` port
=======================  ==========================  ===========================================
``fetch_req_ready``      logic                       ``fetch_req_ready_i``
``fetch_rsp_valid``      logic                       ``fetch_rsp_valid_i``
``fetch_rsp``            ``dl_fetch_rsp_t``          ``fetch_rsp_i``
``data_gnt``             logic                       ``data_gnt_i``
``data_rsp_valid``       logic                       ``data_rsp_valid_i``
``data_rsp``             ``dl_data_rsp_t``           ``data_rsp_i``
``irq``                  ``dl_irq_t``                ``irq_i``
``debug_halt_req``       logic                       ``debug_halt_req_i``
``debug_resume_req``     logic                       ``debug_resume_req_i``
``dbg_reg_req_valid``    logic                       ``dbg_reg_req_valid_i``
``dbg_reg_req``          ``dl_dbg_reg_req_t``        ``dbg_reg_req_i``
``clock_en``             logic                       enable of the core's clock gate (the
                                                     slot computes it from the slot's
                                                     ``sleep``/``wake``)
``hart_id``              logic [31:0]                ``hart_id_i``
``boot_addr``            logic [31:0]                ``boot_addr_i``
``fetch_enable``         logic                       ``fetch_enable_i``
=======================  ==========================  ===========================================

The remaining ``dl_core`` inputs come from the redundancy and recovery units themselves:
``hold_i`` and ``clear_i`` from ``core_hold_o`` and ``core_clear_o`` below, ``restore_valid_i`` and
``restore_i`` from ``dl_recovery``.

Module ports (``N = NumCores``, ``G = N/2`` group slots):

==========================  ====  ======================  ======================================
port                        dir   type                    meaning
==========================  ====  ======================  ======================================
``clk_i``, ``rst_ni``       in    logic                   core clock (ungated), reset
*core side*
``core_out_i``              in    core_out_t [N]          outputs of core i
``core_in_o``               out   core_in_t [N]           inputs to core i (fan-out)
``core_hold_o``             out   logic [N]               ``hold_i`` of core i: member of a held
                                                          group, of a group that the recovery
                                                          unit holds or that is being locked,
                                                          a member that the recovery unit holds
                                                          alone (outvoted), or in a clear cycle
                                                          (flops and one AND-OR; due 200 ps
                                                          after the edge)
``core_clear_o``            out   logic [N]               ``clear_i`` of core i: one-cycle pulse
                                                          (flops and one AND-OR): recovery
                                                          clear, helper of an exit, returning
                                                          helper, split of a held group
*slot side*
``slot_out_o``              out   core_out_t [N]          to slot i: core i, the group's voted or
                                                          checked stream, or idle
``slot_in_i``               in    core_in_t [N]           from slot i
*register target*
``reg_req_valid_i``         in    logic                   request valid/ready (``PageHmr``)
``reg_req_ready_o``         out   logic
``reg_req_i``               in    reg_req_t
``reg_rsp_valid_o``         out   logic                   response valid/ready, one cycle after
``reg_rsp_ready_i``         in    logic                   acceptance at the earliest
``reg_rsp_o``               out   reg_rsp_t
*to other units*
``group_mode_o``            out   hmr_mode_e [G]          mode of group slot g (registered)
``core_helper_o``           out   logic [N]               core i is a helper in a group
``resv_clear_o``            out   logic [N]               one-cycle pulse: the mode of core i's
                                                          group changed or its group was
                                                          released (LR/SC reservation clear of
                                                          ``dl_spm``)
``group_mismatch_o``        out   logic [G]               this cycle's outputs of the group in
                                                          slot g differ (combinational, late):
                                                          in dual mode the backup must not be
                                                          taken in this cycle
``core_mismatch_o``         out   logic [N]               core i differs (triple: from the vote;
                                                          dual: both members), combinational
``group_nomajority_o``      out   logic [G]               triple in slot g has two differing
                                                          members (combinational, late)
``helper_irq_o``            out   logic [N]               split-lock helper interrupt of core i
                                                          (level, registered; to ``dl_event``,
                                                          platform bit ``IrqPlatHelper``)
``group_event_o``           out   logic [G]               one-cycle pulse (registered): a mode
                                                          change or a recovery of group slot g
                                                          ended (event line ``EvLineGroup0 + g``)
``sync_req_o``              out   logic [G]               a new group in slot g is locked: copy
                                                          the main core's backup into every
                                                          member (level until release)
``sp_write_o``              out   logic [N]               SP[i] written by requester i (pulse)
``sp_write_zero_o``         out   logic [N]               ... with the value 0
*from the recovery unit*
``rec_hold_i``              in    logic [G]               hold every member of slot g (flop;
                                                          arrives 100 ps after the edge)
``rec_clear_i``             in    logic [G]               clear every member of slot g (flop;
                                                          only with ``rec_hold_i``, asserted)
``rec_member_hold_i``       in    logic [N]               hold core i alone: an outvoted triple
                                                          member (flop; arrives 100 ps after
                                                          the edge)
``rec_busy_i``              in    logic [G]               a sequence of slot g is running
``rec_held_i``              in    logic [G]               slot g stays held (uncorrectable word
                                                          of a pair, restart limit)
``sync_fail_i``             in    logic [G]               the lock sequence of slot g found an
                                                          uncorrectable word: abort the entry
``group_release_i``         in    logic [G]               a sequence of slot g ended: clear the
                                                          held state and OUTVOTED, pulse the
                                                          members' reservation clears and the
                                                          group event; end a lock
``rec_event_valid_i``       in    logic [G]               fault event of the recovery unit for
``rec_event_i``             in    fault_event_t [G]       group slot g (log, fault output)
*fault reporting*
``fault_valid_o``           out   logic [G]               group slot g has a fault (registered,
                                                          sticky until cleared in FAULT_OUT)
``fault_code_o``            out   dl_fault_e [G]          code of the first fault since the
                                                          clear
``irq_host_o``              out   logic                   host interrupt request (registered,
                                                          level)
==========================  ====  ======================  ======================================

``hmr_mode_e``: ``HmrIndependent`` (0), ``HmrDual`` (1), ``HmrTriple`` (2).

Datapath
--------

Mode decode
~~~~~~~~~~~

The mode registers (the active pair and triple of each group slot, flops of
``dl_hmr_splitlock``) hold one enable bit per pair and per triple. From them, each core has a
one-hot source select among its own slot, its pair's main slot and its triple's main slot (the
candidates are constants of the configuration), and each slot has a one-hot output select:
independent, pair main, triple main or idle (helper).

These selects are registers of their own, not a decode behind the mode registers. Each state
machine also gives the next state of its mode (``pair_next_o``, ``triple_next_o``), and
``dl_hmr`` decodes that next state and loads the result in the same edge that loads the mode
registers, so in every cycle every select equals the decode of the present mode (asserted). Three
sets, by use:

* membership (``sel_pair``, ``sel_triple`` per core): the mismatch flags, the held state of the
  register page and the started and returning state; plain flops (the hold and clear gates
  have copies of their own, *Hold and clear*);
* fan-out source select (own, pair main, triple main, per core) and slot output select (own,
  pair, triple, idle, per slot): each bit drives a whole bundle; loaded only in a cycle in which
  a mode changes, which keeps them separate flops from the membership selects in synthesis.

Timing argument. A mode register changes only through its split-lock state machine: a mode
request decided in its acceptance cycle (a register write), a lock, the end of a lock sequence or
a failed one, an exit or a split. Each of these is ordered by the split-lock and recovery
sequences: a group is formed only at a lock, with every member asleep and its slot idle, or before
its cores have started; it is split only with the helpers cleared (held in that cycle) or the
group held. The next state comes from flops, the register request, the recovery unit's flops
and the lock condition, whose latest inputs are a member's ``wake`` and its slot's data request
valid; these paths end at the select flops (a decode of a few gates and, for the bundle selects,
the enable) with most of the cycle left, and the grant never reaches them. The selects
therefore start every datapath path at a flop: the data request valid crosses one sum of
products of the members' valids into the slot (below); the request fields the triple's majority
gate and one AND-OR; the grant crosses one AND-OR of the fan-out into the members;
``core_hold_o`` and ``core_clear_o`` are one flop per core (the clear's a copy inside its gate)
and one AND-OR with membership flops of their own and the recovery unit's hold and clear flops
(*Hold and clear*). None of them
starts at a mode register or crosses its fanout tree.

The slot logic works on per-slot vectors of the group state (the pair's and the triple's mode,
next mode, held state and next held state, their gated bundles, the other members' request
valids, the sequence hold): each group vector zero-extended to one entry per slot, so that an
entry is 0 where the slot is no main slot of a pair (``s >= N/2``) or of a triple
(``s >= N/3``), and the constant zeros remove the unused terms in synthesis.

The hold terms of the data request valid (held state, a sequence's hold, this unit's clear, all
flops) are folded into the select of the slot output. With ``v`` the main core's valid, ``h``
the pair helper's, ``m1`` and ``m2`` the other triple members', ``po`` the own pass term and
``pp``, ``pt`` the pair and triple pass terms with the sequence hold (a flop of the lock and of
the recovery unit) ANDed in, the request valid of slot ``s`` is the sum of products::

    v AND po  OR  v AND h AND pp  OR  v AND m1 AND pt  OR  v AND m2 AND pt  OR  m1 AND m2 AND pt

which is ``own valid AND own pass OR (v AND h) AND pair pass OR majority(v, m1, m2) AND triple
pass`` spread out, with no separate majority or AND stage before the select. This function is a
module of its own, ``dl_hmr_req_gate``, kept as such in synthesis (``keep_hierarchy``, as the
core's late gates): the mapper sees neither the late arrival of the valids nor the grant loop's
budget, and in the flat netlist it shared the valids' gates with the voters' and the checkers'
logic on the same bits and put the slot's gates behind the buffers of those other loads. Kept
apart, the valids' seven inputs map alone in two levels of gates, and each valid drives the
gate's pin directly. It equals the valid of the selected, gated bundle (asserted), and a
triple's only while its majority presents a request (asserted).

What acts in the compare's cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The members' compare (a pair's full check, a triple's voter flags) settles late in the cycle: it
starts at outputs of the cores that are themselves combinational (debug mode, the data cancel,
``wake``) and ends in OR trees over the whole bundle. Only two things act on it in its own
cycle:

* the cancel: the gating of the main slot's outputs (*Dual mode*, *Triple mode: two differing
  members*) and the mismatch outputs to the recovery unit (``group_mismatch_o``,
  ``core_mismatch_o``, ``group_nomajority_o``, combinational);
* the hold: the registers that stop the group from the next cycle, each loaded through a few
  gates behind the compare and with no other load on that path: the held state of the pair or
  triple (one flop each), the per-core hold flop ``hold_q`` of each member (*Hold and clear*),
  and the triple's OUTVOTED mask (three flops).

Besides these, the compare is registered as it is (registered compare flags, each a flop behind
the compare with no logic after it): the split-lock flag ``sl_mismatch_q`` (the group's outputs
in the cycle before may start a recovery sequence), and the fault log's event stage (the
events of every source, one cycle). The fault outputs ``fault_valid_o`` and ``fault_code_o`` are
set in the cycle after the event, as before (two gates behind the event). Every other register
of the unit (the mode and split-lock state, the registered selects and pass terms, the clears,
the helper interrupts, the group events, the reservation clears, the started, returning and
outstanding state, the log's capture registers) is loaded from flops, the register request,
the recovery unit's inputs and the cores' sleep, wake and request valids only, never from the
compare of the same cycle. In cycle terms:

* the split-lock state machine decides an exit with the registered flag: an exit request in a
  cycle whose *previous* cycle's outputs may start a sequence waits in EXIT (case 10);
* the compare does not count in the cycle in which an exit is applied outside a sequence's
  release (case 10, or a pending exit applied with no sequence running: ``exit_o`` of the state
  machine, from flops and the register request): no mismatch output, no held state, no
  OUTVOTED, no fault event, no gating by the check. An exit applied in the release cycle of a
  sequence (case 7) is not exempt: the recovery unit's release depends on that cycle's
  compare (a new mismatch restarts the sequence instead), so the exemption, which would close
  a combinational loop through the release, is not taken there, and the compare counts as
  before. The main slot's outputs in that cycle are
  the pair's main bundle (its data request valid as always from both copies) or the triple's
  vote, as in any matching cycle; the group's protection ends with the cycle before the exit,
  which is the same as an exit one cycle earlier. (Before this, an exit in a mismatch cycle
  was not applied in that cycle, which needed the compare in the mode registers' next state.)
* the pass terms of the slot's request valid no longer hold the held state: the pair's and the
  triple's pass terms are ANDed with the held flop itself and the sequence hold (all flops), so
  the slot's request valid is the same in every cycle;
* the fault log's head, count, overflow flag and the host interrupt from a non-empty log
  (``IRQ_ENABLE`` bit 1) come one cycle later than before; every entry's stamp is still the
  cycle of its event, the order of the entries and the fault outputs are unchanged.

Fan-out (``dl_hmr_fanout``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A member of a group receives the whole bundle of its group's main slot, in the same cycle and bit
for bit: fetch ready and responses, data grant and responses, interrupts, debug requests and the
debug register port, the clock enable, the hart ID, the boot address and the fetch enable. The
hart ID of every member is therefore the main core's ID (ID remap): a group is one logical core.
The bundles arriving from the helpers' slots are not used while the group exists; the interrupt
controller and event unit keep what is addressed to a helper pending (architecture, Grouping and
split-lock). An independent core receives its own slot's bundle.

Outputs
~~~~~~~

Slot ``s`` carries:

* independent: core ``s``'s bundle unchanged;
* helper of a group: idle, all zero (no valid, no kill, no flush, no cancel);
* main of a triple: the bitwise majority of the three members' bundles (``dl_hmr_voter``). A core
  whose bundle differs from the majority in any bit is flagged (``core_mismatch_o``); while only
  one member differs, the group runs on. The first cycle a core is flagged since the last write of
  its triple's mode register logs ``FaultTripleOutvote`` with that core's index; the flagged cores
  accumulate in the triple's OUTVOTED field. Two differing members are treated as below
  (*Triple mode: two differing members*);
* main of a pair: the main core's bundle, gated by the pair's checkers as below.

Dual mode: what "nothing leaves" means
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full check compares the pair's whole bundle every cycle, the backup report, ``wake`` and
``data_cancel`` included. Some of these are combinational in the core (the backup report
follows the WB stage, ``data_cancel`` the PMP check and the trap of an older instruction,
``wake`` the interrupt inputs), so the result is late.

In a cycle where the full check fails, or while the pair is held:

* ``fetch_req_valid``, ``fetch_kill``, ``icache_flush``, ``dbg_reg_req_ready`` and
  ``dbg_reg_rsp_valid`` of the main slot are 0;
* ``data_cancel`` of the main slot is 1 whenever a data request is presented.

The data request valid of the main slot is the AND of the two copies' valids; it is 0 while the
pair is held or held by a sequence. It is deliberately not gated by any compare. The scratchpad
grants in the same cycle, combinationally, so a compare on the valid would sit in series with the
bank arbitration and the grant that returns to the cores: the scratchpad grant loop leaves this
unit 200 ps from the cores' request to the slot's (*Timing budget*), and a compare of the 73
request bits alone (XOR, a 74-input reduction, the gate) takes about 380 ps at the slow corner
(``make synth-dl_hmr``, before this choice). The full check, which covers the request fields, the
late ``data_cancel`` and everything else, would moreover be a timing loop through the grant.
Where the two copies present requests that differ (in the fields, or in anything else), the
main core's request therefore does leave and may be granted: the grant has already been given
when the mismatch is known. The data port protocol makes that safe: the cancel is forced to 1 in
that grant cycle, and a cancelled access has no side effect anywhere (no write, no AMO, no
work-queue pop, no claim; the data router registers a cancelled register or fabric access and
answers it itself) while still returning its one response. So nothing the pair emits in a
mismatch cycle takes effect in memory or at a register target; a grant and an ignored response
are the only trace. That response reaches both cores in the next cycle, when they are already
held, and a held core may drop a response (unit interfaces, Core: a hold is always followed by a
clear). Where only one copy presents a request, none leaves.

In the mismatch cycle the cores still see the slot's fetch ready and data grant: a core may believe
a fetch was accepted that the L0 never saw, or (when only the other copy presented a request)
that a data request was still waiting. Neither matters, because the pair is held from the next cycle and must be
cleared before it runs again. The pair's inputs are never altered: both members keep receiving the
main slot's bundle bit for bit.

A failing full check of a pair that is not yet held, outside a recovery or lock sequence
(``rec_busy_i`` and the split-lock SYNC state low), sets the pair's held state (registered, so
``core_hold_o`` rises in the next cycle), raises ``group_mismatch_o`` and logs
``FaultDualMismatch`` with the main core's index (a pair cannot tell which core is wrong). The
recovery unit starts its sequence on the same ``group_mismatch_o`` (*Rapid recovery unit*).
During a sequence the members differ by construction until they are restored, so ``dl_hmr``
logs no mismatch event and sets no held state then; the recovery unit decides what a mismatch
during its sequence means (``FaultRecoveryAgain``).

Hold and clear
~~~~~~~~~~~~~~

``core_hold_o[c]`` of a member ``c`` of the active group in slot ``g`` is the OR of: the group's
held state, ``rec_hold_i[g]``, the split-lock SYNC state of slot ``g``, the member's clear
cycle, and ``rec_member_hold_i[c]``. ``core_clear_o[c]`` is the OR of ``rec_clear_i[g]`` (members of the active group), the
clear of the helpers at an exit or an aborted entry, the clear of a returning helper
(*Split-lock*) and the clear of a held group's split.

Both gate the core's request valid as its last gate, and the core's timing budget takes them
200 ps after the clock edge (``syn/constraints.sdc``), so they leave from flops through one
AND-OR each. The terms known one cycle ahead, the held state and the lock of the core's group
and this unit's clear, are one flop per core (``hold_q``), loaded with the next cycle's
membership, held state and lock (the next mode and the groups' next held state, the same next
states that load the select and held flops) and this unit's next clear; it equals the held
state, the lock and the clear of its cycle (asserted). The lock of the next cycle is decoded
from the split-lock state machine's outputs: a slot's group is locked from the edge at which its
mode becomes active while the slot is in ENTRY (the only way from ENTRY into an active mode)
until its release (``group_release_i``) or the end of its active mode (a failed lock sequence, a
split); the decode is asserted equal to the lock one cycle later. The recovery unit's hold and
clear (flops there, due 100 ps after the edge) are ANDed with membership flops of their own::

    core_hold_o[c]  = hold_q[c]  OR rec_member_hold_i[c]
                                 OR (member of pair p AND rec_hold_i[p])
                                 OR (member of triple t AND rec_hold_i[t])
    core_clear_o[c] = clear_q[c] OR (member of pair p AND rec_clear_i[p])
                                 OR (member of triple t AND rec_clear_i[t])

``rec_member_hold_i[c]`` is the recovery unit's hold of an outvoted triple member held alone
(*Rapid recovery unit*, Outvoted member; a flop there, due 100 ps after the edge like its group
hold), so the core's ``hold_i`` is ``core_hold_o`` itself, with no gate after this unit. Each is
one gate module per output and core (``dl_hmr_hold_gate``, an AND-OR), kept as a module
of its own in synthesis for the same reason as the request gate. Its membership flops are its
own and sit inside the kept gate module (the same membership as ``sel_pair`` and ``sel_triple``,
asserted), so that synthesis merges them neither with those flops, which the members of a group
share and which drive the mismatch flags, the started and returning state and the register
page, nor with a mode register: where a core is a member of one group only (core 2 at
board-mgmt, in the triple alone), its membership's next value is the D input of that group's
mode register, and the flop it was merged with drove the mode's whole fanout (board-mgmt run,
*Implementation*, Board-mgmt synthesis); ``hold_q`` drives only its gate. This unit's clear flop ``clear_q`` has other loads (the slot's forced kill and gating,
the meeting condition), so the clear gate takes a copy of it that drives the gate alone: the gate
module of the clear holds the flop itself (``dl_hmr_hold_gate`` with ``BaseFlop``), loaded from
the same next clear as ``clear_q`` and reset with it, so that the two are equal by construction
(asserted). Inside a module kept in synthesis the copy cannot be merged with ``clear_q``, whose
D input is the same net.

The recovery unit clears a group only while it holds it (``rec_clear_i`` only with
``rec_hold_i``, asserted in both units), so the recovery clear needs no term of the hold. In a
cycle where ``rec_clear_i[g]`` is 1, the main slot's ``fetch_kill`` is forced to 1
(the members are held, so no fetch request leaves): it discards every answer the slot's L0 still
owes to fetches accepted before the hold, because a cleared core expects none. The same forced
kill comes at the main slot in the first cycle of a lock (*Split-lock*) and at the core's own
slot in every clear of an independent core by this unit (exit, failed lock, returning core,
split of a held group), where the slot's request valids and flush are also 0. While a sequence
holds the group (``rec_hold_i[g]`` or the lock of slot ``g``, both flops) the main slot is gated
as for a held group: no fetch valid, kill (except the forced one), flush, debug handshake or data
request valid leaves, and a presented data request is cancelled.

Leaving the held state
~~~~~~~~~~~~~~~~~~~~~~

A held core has dropped responses and holds pipeline state that disagrees with its partner's, so
it must never run again without a clear. The held state is therefore left in two ways only:

* ``group_release_i`` of the group slot. The recovery unit raises it in the last cycle of its
  sequence, after it has drained the group, cleared the members and restored them; the held
  state, OUTVOTED and ``rec_hold_i`` fall together at the end of that cycle;
* the split of a held group that no recovery can release (``rec_held_i``: a pair with an
  uncorrectable backup word, or the restart limit; or the held state with no sequence running,
  which happens only while no recovery unit drives the inputs): an accepted request that writes
  EN = 0. In
  the first cycle of the independent mode ``core_clear_o`` of every member is 1 for one cycle,
  with ``core_hold_o``, so that nothing the core computed before the clear leaves its own slot.
  From the next cycle each member runs alone and, since its fetch enable is still 1, restarts
  from its own boot address; its first cycle after the clear is a fetch kill cycle.

A rewrite of the mode register with EN = 1 is accepted (it clears REJECTED, and a triple's
OUTVOTED mask) but leaves the held state as it is.

Triple mode: two differing members
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The majority protects a triple against one differing member only. The unit treats a triple as
having no trustworthy majority (``group_nomajority_o``) when, in one cycle, more than one member
is flagged, or a member is newly flagged while another one is already in OUTVOTED. In that cycle
the triple's main slot is gated like a mismatching pair's: no ``fetch_req_valid``,
``fetch_kill``, ``icache_flush``, ``dbg_reg_req_ready`` or ``dbg_reg_rsp_valid`` leaves, and a
presented data request is cancelled in its grant cycle. The voted data request valid itself is
not gated in that cycle, for the same timing reason as a pair's full check (the condition is
known late, from the voters' flags). From the next cycle the triple is held (``core_hold_o`` of
its three members, HELD bit 24 of TRIPLE_MODE[k], registered); while held, nothing leaves the
main slot, data request valid included. The recovery unit then runs its sequence (the backup set
was not written in that cycle) and releases the triple. Every flagged member is logged: one
``FaultTripleOutvote`` entry carries the lowest newly flagged member in its core field, MULTI,
and in MEMBERS every member flagged in that cycle (bit m = member m).

One differing member (one newly flagged member and OUTVOTED empty) leaves the voted stream
intact: the triple runs on in that cycle, and the recovery unit re-synchronizes it at once with
its sequence (policy bit DEFER_TRIPLE of the recovery page 0: the default), which also clears
OUTVOTED at the release; with DEFER_TRIPLE = 1 the triple runs on with the member outvoted until
a second member differs or software requests the re-synchronization.

Fault log (``dl_hmr_fault_log``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Event sources are the ``G`` group slots, the mode register (rejected requests) and the ``G``
recovery sources (``rec_event_valid_i``: ``FaultBackupCorr``, ``FaultBackupUncorr``,
``FaultReplay``, ``FaultRecoveryAgain``), in this order: ``2G + 1`` sources. Each source has
a one-entry capture register, loaded with the code, the core
index, the group slot, a flag for more than one flagged core, the flagged members and the cycle
stamp (a free-running 32-bit cycle counter). A round-robin arbiter (``dl_rr_arb``) moves one
captured entry per cycle into the log FIFO (``dl_fifo_sync``, ``FaultLogDepth`` entries), offered
only in a cycle where the FIFO has space, so the arbiter holds no grant. While the FIFO is full
entries wait in their capture registers; an event of a source whose capture register is still
occupied is lost and sets the sticky OVERFLOW flag. Software reads the oldest entry in FAULT_HEAD
and FAULT_STAMP and removes it with a write to FAULT_POP; reading never pops. The events of
every source first pass a register stage of one cycle (the registered compare flags of the
group sources, *What acts in the compare's cycle*), so a capture register is loaded at the end
of the cycle after its event, with the stamp of the event's cycle; an entry reaches FAULT_HEAD
three cycles after its event at the earliest.

The log is in time order only while no entry has had to wait. Once the FIFO has been full, the
waiting capture registers enter it in the arbiter's round-robin order as space frees, not in the
order of their events; the stamp of every entry is still the cycle of its event. Software that
needs the time order after a full log sorts the entries by FAULT_STAMP.

A group slot's fault output (``fault_valid_o``, ``fault_code_o``) is set by every logged fault of
that group slot, from its group source or its recovery source, except ``FaultModeReject`` (a
software error, not a fault of the group), directly from the event, independent of the log's
space; when both sources of a slot have an event in one cycle the group source's code is kept.
It keeps the first code until software clears it in FAULT_OUT; an event in the clearing cycle
sets it again. ``irq_host_o`` is registered: the OR of (any fault output and IRQ_ENABLE bit 0)
and (log not empty and IRQ_ENABLE bit 1).

Mode requests
~~~~~~~~~~~~~

A write with byte 0 enabled to PAIR_MODE[k] or TRIPLE_MODE[k] is a mode request with EN = bit 0
for the *target* group (pair k or triple k, group slot k, main core k). A core has *started* once
its fetch enable input (after the fan-out) has been 1 since reset or since its last
``core_clear_o``; a group has started when any member has. The request is decided in the cycle it
is accepted, in this order:

=====  ===================================================  =======================================
case   condition                                            effect
=====  ===================================================  =======================================
1      EN = 1 and a core of the target is in an active      rejected (REJECTED, ``FaultModeReject``
       group of the other kind or in a pending entry of     with the group slot and core k)
       one (overlap)
2      EN = 1, target active or pending                     accepted, no change (REJECTED cleared;
                                                            a triple's OUTVOTED cleared)
3      EN = 1, target inactive, not started                 active from the next cycle (the
                                                            configuration before startup)
4      EN = 1, target inactive, started, requester is       entry starts: SL_STATE = ENTRY
       core slot k (the main core itself)                   (*Split-lock*)
5      EN = 1, target inactive, started, other requester    rejected
6      EN = 0, target in ENTRY                              entry aborted (*Split-lock*)
7      EN = 0, target in SYNC, or active with a recovery    exit pending (SL_STATE = EXIT): applied
       sequence running (``rec_busy_i``, not                in the cycle after the sequence's
       ``rec_held_i``)                                      release, as in case 10
8      EN = 0, target active, not started, not held         independent from the next cycle, no
                                                            clear
9      EN = 0, target active, ``rec_held_i``, or held       split of a held group: every member
       (HELD) with no sequence running                      cleared (*Leaving the held state*),
                                                            started or not
10     EN = 0, target active, otherwise                     exit (*Split-lock*): independent from
                                                            the next cycle, helpers cleared, the
                                                            main core goes on; in a cycle after
                                                            one in which the group's outputs
                                                            differed (registered flag), exit
                                                            pending (SL_STATE = EXIT), applied in
                                                            the next cycle if no sequence has
                                                            started, else as case 7; in the cycle
                                                            the exit is applied the compare does
                                                            not count (*What acts in the
                                                            compare's cycle*)
11     EN = 0, target neither active nor pending            accepted, no change
=====  ===================================================  =======================================

An accepted request clears REJECTED; a rejected one sets it and leaves every state as it was.
The bus response is OK in every case: software reads REJECTED, ACTIVE and SL_STATE. Every change
of the active mode pulses ``resv_clear_o`` of every member (the core's LR/SC reservation; also
at each ``group_release_i``) and ``group_event_o`` of the slot. Before a group of cores that have
not started forms (case 3), software must give every helper the main core's boot address
(BOOT_ADDR in cluster control): the checkers and voters compare the whole bundle, payload
included, and a helper that still holds its own boot address differs from the main core in the
first cycle of the new mode.

Split-lock
----------

Module ``dl_hmr_splitlock``, one per group slot, after the reference paper's split-lock section
(mission-critical section: entry by a mode-register write of the main core, helper interrupts
through the event unit, state save of the helpers on their stacks, SP registers, a meeting point,
lock, synchronous clear, the main core's state into every member; exit: the main core goes on,
the helpers are cleared and boot, and their boot code reloads their state through their SP
register). The rapid recovery unit's backup set replaces the main core's software save, as in
the paper's rapid-recovery variant.

States (SL_STATE of the mode registers): IDLE (0), ENTRY (1), SYNC (2), EXIT (3, exit pending).
The pending group's kind (pair or triple) is latched at entry; SL_STATE reads in the mode register
of that kind, and the other kind's register of the slot reads IDLE. One state machine per group
slot holds the slot's mode (pair, triple or independent) together with its state: a slot's pair
and triple share the main core, so at most one of them is active or pending.

Per-ID stack-pointer registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SP[i] (page ``PageHmr``, 0x080 + 4i, ``i < N``, RW, reset 0) belongs to the hart ID ``i``: a
core writes the register of its own ID (in a group, the group's logical ID, the main core's).
Any requester may read and write any SP register; only a write by core slot ``i`` to SP[i]
(``src = i``) has the effects below (``sp_write_o[i]``, and ``sp_write_zero_o[i]`` when the
value is 0).

Entry (independent to dual or triple)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The meeting rule: *the main core writes the mode register and then sleeps in WFI; a helper's
write of a non-zero value to its own SP register marks it saved, and it then sleeps in WFI; the
unit locks once every member sleeps with nothing outstanding.* In detail:

1. Case 4 above starts ENTRY. ``helper_irq_o[h]`` (a flop) is 1 for every helper ``h`` of the
   target from the next cycle until ``h`` is saved. ``dl_event`` delivers it as platform interrupt
   ``IrqPlatHelper`` (mip[16]); a helper that waits at a barrier or for an event is woken by the
   withdraw of its parked read (unit interfaces, Blocking reads, park and withdraw: the pending
   enabled interrupt raises ``wake``); a helper in WFI wakes. A helper takes the interrupt when
   mie[16] and mstatus.MIE allow it.
2. Helper ``h``: its handler pushes its state on its own stack (the frame of the software
   document: x1, x3 .. x31 and its machine CSRs; the frame must be complete in memory before
   the SP write), writes the frame's address (non-zero) to SP[h]: SAVED[h] is set at the end of
   that cycle and ``helper_irq_o[h]`` falls in the next; then it writes 0 to mie (so that nothing
   but the lock ends its sleep; mie is in the frame) and executes WFI in a loop.
3. Main core ``k``: after the mode write (an ordinary store; it completes like every register
   access) it executes WFI in a loop, reading its mode register after each wake until ACTIVE = 1
   (grouped) or SL_STATE = IDLE with ACTIVE = 0 (aborted). It may take interrupts meanwhile.
4. Lock: in the first cycle ``t`` in which

   * every member ``c`` of the target has ``core_out[c].sleep = 1`` and ``core_out[c].wake = 0``,
   * every helper is SAVED,
   * every member's slot is idle: no data request valid on ``slot_out[c]`` and no data access of
     the slot outstanding (``dl_hmr`` counts the slot's grants and responses),
   * the recovery unit of slot ``k`` is idle,

   the group is locked at the end of cycle ``t``. In cycle ``t + 1`` the main slot's
   ``fetch_kill`` is forced to 1: from then on every member receives the main slot's answers,
   and a fetch that the main core's L0 still owes (a sleeping core's gated clock may even have
   missed its acceptance) must reach no member; the members are held, so no fetch request
   leaves. From cycle ``t + 1`` the mode is active
   (ACTIVE = 1: fan-out, voters or checkers, ID remap), SL_STATE = SYNC, every member is held,
   SAVED of the members is cleared, and ``sync_req_o[k]`` asks the recovery unit for its lock
   sequence (check of the main core's backup set, synchronous clear of every member, restore of
   the main core's state into every member, release; *Rapid recovery unit*). The set holds the
   main core's state after its last commit, the WFI (which is legal to leave without an
   interrupt), so the restored next PC is the instruction after that WFI: every member resumes
   there, in lockstep, reads its mode register (ACTIVE = 1) and leaves the loop.
5. At ``group_release_i[k]`` SL_STATE returns to IDLE (or applies a pending exit) and
   ``group_event_o[k]`` pulses.

If the lock sequence finds an uncorrectable word in the main core's set (``sync_fail_i``), the
entry is aborted: from the next cycle the mode is independent again, every helper is cleared (one
cycle, with the hold), the main core is released without a clear (its own state is intact; it
still sleeps and wakes on its next enabled interrupt, for example its group event line in
``dl_event``), ABORTED is set and the group event pulses. The recovery unit logs
``FaultBackupUncorr``.

Abort (case 6, EN = 0 in ENTRY, any requester): helper interrupts fall, SL_STATE = IDLE, ABORTED
is set, the group event pulses, and every helper that is SAVED (or is saved in that cycle)
becomes *returning*. A returning core is cleared (one cycle, with the hold) in the first cycle in
which it sleeps with ``wake`` = 0 and its slot is idle; it then boots from its own boot address,
and its boot code reloads its state through its SP register (below). A write of a non-zero value
to SP[i] by core ``i`` while ``i`` is independent and not a member of a pending entry (a helper
that saved after an abort) also makes it returning; the main core of a pending entry is excluded
too, so that a stray SP write of the main core cannot clear it while the group forms.
RETURNING is in SPLIT_STATUS.

Exit (grouped to independent)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Case 10: any requester (normally the group itself, whose store to its mode register is a
register access of the main slot) writes EN = 0. From the next cycle the mode is independent; the
main core goes on without hold or clear (the response of its store reaches it through its own
slot, which it uses again); every helper is cleared for one cycle (with the hold; the helper's
L0 is invalidated by ``dl_cluster`` as before). The helper then boots from its own boot address
(its FETCH_EN is still 1): the boot code reads SP[hart ID]; non-zero means that a frame is saved:
it reloads every register (x1 .. x31, which also makes the helper's backup set valid again, see
*Rapid recovery unit*) and the frame's CSRs, writes 0 to SP[hart ID] and returns from the helper
interrupt to the thread it interrupted. Zero means a normal boot.

A group formed before startup (case 3) exits the same way once it has started; helpers with
SP[h] = 0 then boot normally.

No member leaves the group unsynchronized:

* an outvoted helper (a triple with POLICY.DEFER_TRIPLE = 1 of the recovery unit, whose helper
  is held alone until a sequence clears it) is cleared with the other helpers and reloads its
  own saved frame, like every helper; nothing of its state in the group is kept;
* the main core, which goes on without a clear, is never held alone: the recovery unit starts its
  sequence at once when the main core differs from the vote, whatever the policy (*Rapid
  recovery unit*, Outvoted member), and an exit request that arrives during a sequence waits
  for its release (case 7);
* an exit request accepted in the cycle after one in which the group's outputs may start a
  recovery sequence (``mismatch_i`` of the state machine: ``sl_mismatch_q``, the registered
  flag of a pair's mismatch; in a triple, two differing members, a newly flagged member, or the
  main core flagged) is not applied in that cycle, since the recovery unit's sequence may not
  yet have raised ``rec_busy_i`` (and a deferred access of the main slot, *Rapid recovery
  unit*, When the hold starts, would never be answered once the group is split): SL_STATE
  becomes EXIT, and the exit is applied in the first later cycle with no sequence running, no
  lock, no request and no such registered flag (an outvoted helper with DEFER_TRIPLE = 1 starts
  no sequence: the exit follows one cycle later), or else at the release of the sequence, as
  case 7. A helper held outvoted stays flagged but is not newly flagged, so it does not keep the
  exit waiting;
* in the cycle in which an exit is applied outside a sequence's release the compare does not
  count (``exit_o`` of the state machine, from flops and the register request; at a release
  the recovery unit decides on that cycle's compare): the group's outputs leave ungated by the
  check, as the main core's own, no mismatch output reaches the recovery unit, and nothing is
  held or logged. The main core goes on from there alone, so a difference that first shows in
  that cycle is outside the section, as one in the next cycle would be. The state machine's
  next state never depends on the compare of its own cycle (*What acts in the compare's
  cycle*).

Software re-synchronization of a triple
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the recovery unit finds an uncorrectable backup word in a triple, it releases the triple
without a clear and raises ``sw_recovery_irq_o[k]`` (platform bit ``IrqPlatRecovery``). The
group's handler saves its whole state (every register, every writable CSR of ``dl_csr_state_t``,
counters and event selectors included) on its stack, writes the frame's address to SP[k] (the
group's logical ID), writes 0 to mie and sleeps in WFI; once it sleeps with its slot idle, the
recovery unit clears every member; they boot from the main core's boot address, the boot code
finds SP[k] non-zero, reloads every register and every saved CSR, writes 0 to SP[k] (which ends
the recovery: OUTVOTED cleared, group event) and returns from the interrupt.

Budget
~~~~~~

Lock to release: one cycle to the sync request, then the recovery unit's 25 cycles (check 6,
clear 1, restore 16, release; *Rapid recovery unit*, Cycle budget), and two cycles to the first
fetch: 28 cycles. The helper interrupt leaves one cycle after the mode write is accepted. The
rest of the 450-cycle target (independent to triple, software save included) is software. Exit:
the mode is independent one cycle after the write; the helper's clear is in that cycle; the
200-cycle target covers the helpers' boot and reload.

The software of ``sw/`` (*Software*, Split-lock routines) keeps both paths short: the helper's
save reuses the trap entry's frame of the caller-saved registers, ``mepc`` and ``mstatus`` and
adds 14 registers and 5 CSRs; the reload is the boot code's first step, before ``gp``, ``mtvec``
and the stack, loads the CSR values ahead of their writes and returns straight to the trap
entry's epilogue. Estimate from the instruction counts and the core's issue rules (a CSR
instruction and a fence serialize, about 4 cycles each; one store or load per cycle; an uncached
register access about 6 cycles), with every fetch hitting in the L0 or L1:

=========================================  ===============  ================================
step                                        cycles           from
=========================================  ===============  ================================
main core: mode write accepted              0                ``dl_split_enter``
helper interrupt up, helper wakes, traps    1 .. 8
trap entry: 18 stores, 3 CSR reads          about 35         ``dl_trap_entry``
save: 16 stores, 6 CSR reads, fence, SP     about 65         ``dl_split_helper_save``
write, ``mie`` write, WFI
lock (last member asleep) to release        28               above
members read the mode register, return      about 15         ``dl_split_enter``
**independent to triple**                   **about 155**    target 450
group: mode write (EN = 0) accepted         0                ``dl_split_exit``
helpers cleared, boot code, SP read         about 20         ``boot.S``
reload: 5 CSR writes, 16 loads, SP write    about 45         ``dl_split_helper_restore``
of 0
trap-entry epilogue: 2 CSR writes, 17       about 30         ``dl_trap_entry``
loads, ``mret``
**back to independent**                     **about 100**    target 200
=========================================  ===============  ================================

Cold instruction fetches add the L1 or fabric latency per 32-byte line (the entry path is about
six lines, the exit path about five); with ``DL_SPLIT_SAVE_PMP`` (PMP registers saved and
reloaded) each path takes about 100 cycles more.

Measured (``make test_top_sl_mode_switch_triple`` and ``test_top_sl_mode_switch_pair``, the
top-level tests of the mission-critical section, flow-offload, on an earlier design: the
redundancy unit with the recovery unit but before the event unit, with the helper interrupt
wired straight to the cores; not reproducible on the present design): independent to triple
301 cycles, back 158; independent to dual 240,
back 156 (from the main core's call of ``dl_split_enter`` to its first instruction in the
section, and from its call of ``dl_split_exit`` to the last helper's first instruction back in
its thread; cold caches). Board-mgmt (``test_top_sl_mode_switch_triple_bm``, same setting; the
requirements measure the targets at flow-offload only): 495 and 189 cycles. There, by a probe
of the unit's signals in the same run, the helpers' SP writes came 246 and 425 cycles after
their helper interrupts (the estimate above: about 110), the lock 9 cycles after the last one
and the release 23 cycles after the lock: the entry is dominated by the helpers' first, cold
fetches of the trap entry and the save (each core runs its own copy of the routines) through
the smaller L1 with two refill slots and the 64-bit master port. The figures
move by tens of cycles with the code's placement in the caches: two other placements of the
same routines measured 258 and 164, and 288 and 181 cycles at flow-offload. An earlier version
of the exit path (``mcause`` and ``mtval`` reloaded, a fence before the SP write, the reload
after ``gp``) measured 202 cycles back.

Timing budget
-------------

The unit is combinational between the cores and the slots except for the mode, held, fault and
register state. At 2.5 ns (slow corner) the added logic per path is:

==================================  ================================================================
path                                logic added by ``dl_hmr``
==================================  ================================================================
slot inputs to cores (grant, ready  one AND-OR of three sources (own, pair main, triple main),
fetch and load data, ...)           selects from flops
triple outputs to the slot          one majority gate (2 levels) per bit
data request valid to the           the slot's request gate (``dl_hmr_req_gate``): the pair's
scratchpad arbiter                  AND, the triple's majority and the pass terms in one sum of
                                    products, two levels; the operands come from the core's
                                    EX/MEM register
hold and clear to the cores         one AND-OR (``dl_hmr_hold_gate``) of a flop per core and the
                                    recovery unit's flops, due 200 ps after the edge
pair data cancel                    full check: XOR and an OR tree over the whole bundle (about
                                    1.8 kbit at flow-offload, 11 two-input levels, fewer with wider
                                    gates), then one OR; late in the cycle, like the PMP cancel it
                                    joins, and not in series with the grant
pair fetch valid, kill, flush,      the full check, then one AND; in series with the L0's request
debug handshakes                    and the debug module's handshake
voter flags, fault events           compare and OR trees ending in the fault log's capture flops
==================================  ================================================================

Budgets (``syn/constraints.sdc``, path budgets of the scratchpad grant loop): 200 ps from the
cores' data request to the slot's, 75 ps from the slot's grant to the members', and
``core_hold_o`` and ``core_clear_o`` settled 200 ps after the clock edge, the core's budget for
its ``hold_i`` and ``clear_i``, which they drive with no gate between; the recovery unit's
``rec_hold_i``, ``rec_clear_i`` and ``rec_member_hold_i`` (flops there) arrive 100 ps after the
edge, and the recovery unit's run checks them out of it by 100: 100 ps to leave the recovery
unit, one gate of this unit, and the core's own gate on its request valid add up within the
core's 300 for its request. The hold and clear budgets are output delays of the SDC; the
request and grant travel inside bundle ports with slower fields, so the SDC sets their input
and output delays on the named bits by field position (the request in at 300 and out by 500,
the grant in at 1425 and out by 1500) and fails when a bundle's width differs from the one the
positions were taken from. The compare chain has budgets of its own
(*Implementation*, Path budgets of the compare chain): the cores' data cancel and wake (bits
1730 and 0 of each core's bundle) arrive at 1000 ps; the compare flags (``group_mismatch_o``,
``core_mismatch_o``, ``group_nomajority_o``) and the slot's data cancel and wake are due by
1700, which leaves the full check 700 ps; the recovery unit's ``group_release_i``, decided on
the same cycle's compare, arrives at 1800 and has 700 ps into the held, lock and split-lock
registers and the registered selects of an exit applied at the release.

Measured (``make BUILD=build-hmr3 SYN_THREADS=1 synth-dl_hmr``, flow-offload, slow corner, no
wires, 2026-12-19, report ``build-hmr3/syn/dl_hmr/report.txt``; ps):

=========================================  ======  ========  ==================================
path                                       budget  before    now
=========================================  ======  ========  ==================================
core data request -> slot data request     200     242.2     150.5 (a request field: input,
(fields and valid)                                           INV, AO21, OAI21, AO22, output)
... the request valid alone                200     242.2     139.2 (MAJ, AO22, output buffer)
slot grant -> members' grant               75      70.1      69.2 (AO221)
flop -> ``core_hold_o`` (after the edge)   200     330.7     149.2 (gate's membership flop,
                                                             INV, AO221)
``rec_hold_i`` -> ``core_hold_o``          200     --        171.9 (AO221)
flop -> ``core_clear_o``                   200     288.4     185.3 (``clear_q``, INV, AO221)
``rec_clear_i`` -> ``core_clear_o``        200     --        173.5 (AO221)
=========================================  ======  ========  ==================================

"Before" is this unit before the request and hold gates, on the same day's RTL (``make
BUILD=build-base synth-dl_hmr``, the SDC without the hold and clear budgets, so the recovery
unit's inputs came at its 30 % input delay): the request through the input's buffer (the valid
drives the voter, the full check, the flags and three slots' selects, fanout 10), AO21, OA21,
two AO32 and an output buffer, the mapper having shared the slot's gates with the voter's
majority of the same valids; the hold and the clear from a membership flop that synthesis had
merged across a triple's three members, through its buffer tree. (The run on the RTL of the
registered selects gave 234.4, 70.1 and 330.9; before the registered selects the request took
433.1 ps, the grant 103.5 and the hold 395.4 from a mode register.) Two attempts came before
the present one (*Implementation*, Critical paths): the request valid as a sum of products and
the held state and this unit's clear in ``hold_q``, without kept modules (request 215.5 ps,
hold 302.1 ps from the lock flop, clear 297.2 ps); then the kept request and hold gates
(request 150.3 ps, valid 140.0 ps, hold 280.7 ps and clear 272.6 ps from the merged membership
flops, 201.7 ps from ``rec_hold_i``), which left the lock's decode into ``hold_q`` and the
gates' own membership flops to the present version.

Measured after the split into ``dl_hmr_slot_out`` and ``dl_hmr_core_state``, the registered
compare flags and the recovery unit's hold of an outvoted member in the hold gate (``make
SYN_THREADS=1 synth-dl_hmr``, flow-offload, slow corner, no wires, 2026-12-19, report
``build/syn/dl_hmr/report.txt``): unit slack -9.8 ps, one failing endpoint of 14,194; ps:

=========================================  ======  ======  ==================================
path                                       budget  before  now
=========================================  ======  ======  ==================================
core data request -> slot data request     200     150.5   152.8 (INV, AO21, OAI21, AO22)
... the request valid alone                200     139.2   139.0 (MAJ, AO22, output buffer)
slot grant -> members' grant               75      69.2    70.4 (AO221)
flop -> ``core_hold_o`` (after the edge)   200     149.2   150.6 (hold flop, NAND2, AO221)
recovery inputs -> ``core_hold_o``         200     171.9   187.7 (``rec_member_hold_i``: INV,
                                                           NAND2, AO221)
flop -> ``core_clear_o``                   200     185.3   209.8 (``clear_q`` of core 1, BUF,
                                                           INV, AO221: over)
``rec_clear_i`` -> ``core_clear_o``        200     173.5   172.1 (AO221)
=========================================  ======  ======  ==================================

"Before" is the run above (``BUILD=build-hmr3``). The miss is one core's clear: the mapper put
the clear gate behind a buffer that it built for the other loads of that core's ``clear_q``
(the slot's forced kill and gating, the meeting condition); the other cores' clears have 15.2
to 19.9 ps to spare. The fix, a copy of the clear flop for the gate alone like the gates'
membership flops, is built (*Hold and clear*) and measured below. A first run of the same target with the
outvoted member's hold as a third term inside the kept gate missed by -10.9 ps at
``rec_hold_i`` (AO22 and OR3, 210.9 ps); the OR ahead of the gate keeps a group hold at one
gate. The registered compare flags leave the request, grant and hold paths as they were; the
worst input-to-register path is now a register write into a helper interrupt flop (+885.9 ps),
where it was a core's output through the voters' flags into the fault log (+963.0 ps).

Measured with the clear gate's own copy of the clear flop and the compare chain's budgets
(*Implementation*, Path budgets of the compare chain: the cores' data cancel and wake in at
1000 ps, the compare flags and the slot's data cancel and wake due by 1700) (``make
SYN_THREADS=1 synth-dl_hmr``, flow-offload, slow corner, no wires, 2026-12-19, report
``build/syn/dl_hmr/report.txt``): unit slack +12.3 ps, no failing endpoint of 14,206, 77,058
cells, 1,174 flip-flops; ps:

=========================================  ======  ======  ==================================
path                                       budget  before  now
=========================================  ======  ======  ==================================
core data request -> slot data request     200     152.8   147.1 (INV, AO21, OAI21, AO22)
... the request valid alone                200     139.0   139.8 (MAJ, AO22, output buffer)
slot grant -> members' grant               75      70.4    70.4 (AO221)
flop -> ``core_hold_o`` (after the edge)   200     150.6   150.6 (hold flop, NAND2, AO221)
recovery inputs -> ``core_hold_o``         200     187.7   187.7 (``rec_member_hold_i``: INV,
                                                           NAND2, AO221)
flop -> ``core_clear_o``                   200     209.8   154.2 (a gate's membership flop, INV,
                                                           AO221)
``rec_clear_i`` -> ``core_clear_o``        200     172.1   169.7 (AO221)
=========================================  ======  ======  ==================================

"Before" is the run above. Every compare-chain port meets its budget (no failing endpoint);
the worst input-to-register path is the data cancel bit, in at 1000 ps, through the full check
into the fault log's event stage (+782.7 ps). This run came before the gates' membership
flops moved into the kept gate modules (*Hold and clear*), which was run at board-mgmt only
(*Implementation*, Board-mgmt synthesis).

Full-check timing and the backup ordering. The core drives ``backup_o`` from a register (unit
interfaces, Redundancy and recovery: the report of cycle ``t`` describes the commits of cycle
``t - 1``), so the full check starts from flops except the data cancel (PMP check, trap of an
older instruction) and ``wake``; those two are its latest inputs. The recovery unit takes the
report of cycle ``t`` together with the result of that cycle's check (``group_mismatch_o``, late)
into its report stage register and writes the backup set in cycle ``t + 1`` only if the check
passed; a mismatch in cycle ``t`` therefore freezes the set before the report of cycle ``t`` is
written, and the set holds the state after the last commits whose report was checked. The replay
log is retired by the same accepted reports (``mem_retire``), so it holds exactly the accesses of
the instructions after that state. ``dl_hmr`` itself takes no timing from the report: it
compares the bundle of each cycle as it comes, ``mem_retire`` included, and passes the main
slot's (voted or checked) report on. At a lock the report of the main core's WFI commit comes in
the same cycle as its registered ``sleep``, so the report of the lock cycle, which the recovery
unit still writes (the trigger is the sync request of the next cycle), already holds the WFI:
the restored next PC is the instruction after it. Where the full check ends, three kinds of
paths start:

* the pair's data cancel, through the data router and the scratchpad crossbar to the bank's
  write enable, the reservation update and the registered targets' commit. This path exists by
  design (architecture, Core: the redundancy check arrives late in MEM as a cancel) and is the
  longest of the three; the cancel must carry the full check, since a data request leaves
  before the check is known;
* the pair's fetch request valid and fence.i flush into the L0: one AND in ``dl_hmr``, then the
  L0's acceptance AND and its RAM read enable (``dl_l0``: the ready does not depend on the
  valid), or the valid-bit clear of both cache levels for the flush. Shorter than the cancel
  path;
* the pair's fetch kill into the L0: the kill enters the L0's answer logic combinationally
  (``fetch_req_ready_o`` and ``fetch_rsp_valid_o`` both depend on it), and both cores' fetch
  stages take those in the same cycle. This is a round trip from the full check through the L0
  and the fan-out back into the cores' fetch-stage flops, and the one to watch in synthesis.

Final choice: the fetch request valid, the kill, the flush and the debug handshakes stay gated
by the full check, so that nothing but a cancelled data request leaves a pair in a mismatch
cycle. If synthesis shows the kill's round trip too long, the kill alone can be gated by the
held state only (registered): a kill acts only inside the slot's L0 (it discards answers and
lookups; neither memory nor the fabric sees it), and the pair is held from the next cycle. The
fetch request valid keeps the full check in every case: a fetch accepted by the L0 can miss and
start a refill on the fabric.

Integration in the cluster
--------------------------

``dl_cluster`` instantiates the unit once (``u_hmr``) on the ungated core clock, between every
``dl_core`` and its core slot; the top-level document gives the connections and the
hierarchical names. In short:

* core side: ``core_out[c]`` and ``core_in[c]`` of ``dl_cluster`` are core *c*'s bundles;
  ``core_hold_o`` and ``core_clear_o`` drive the cores' ``hold_i`` and ``clear_i`` directly;
  the recovery unit's hold of an outvoted member (``rec_member_hold``, a flop there) enters as
  ``rec_member_hold_i``;
* slot side: ``slot_out[s]`` feeds slot *s*'s L0 and data router and the slot's clock-gate
  enable (``clock_en = !sleep || wake`` of ``slot_out[s]``, open in reset); ``slot_in[s]``
  carries the L0's and data router's answers, that enable, the hart ID ``s``, BOOT_ADDR[s] and
  FETCH_EN bit ``s`` of cluster control. Every member's clock gate takes
  ``core_in[c].clock_en || core_hold_o[c] || core_clear_o[c]``, so a group's members sleep and
  wake together, and a held or cleared core gets its clock edges;
* the register target is page ``PageHmr`` of ``dl_periph_xbar`` (present);
* ``fault_valid_o`` and ``fault_code_o`` are the cluster's outputs directly (flops of the fault
  log); ``irq_host_o`` is host-interrupt source 0 of cluster control, whose registered output is
  the cluster's ``irq_host_o``;
* ``resv_clear_o`` drives ``dl_spm`` ``resv_clear_i``; ``core_helper_o`` registered and
  compared with its present value invalidates a helper's L0 in the first cycle its core is
  independent again (architecture, Instruction memory hierarchy);
* ``group_mode_o``, ``core_helper_o``, ``group_mismatch_o``, ``group_nomajority_o``,
  ``sync_req_o``, ``sp_write_o`` and ``sp_write_zero_o`` go to ``dl_recovery``; its
  ``rec_hold``, ``rec_clear``, ``rec_busy``, ``rec_held``, ``sync_fail``, ``group_release`` and
  fault events come back (``u_recovery``);
* ``helper_irq_o`` is ``hmr_helper_irq`` and ``group_event_o`` is ``hmr_group_event`` of the
  cluster, into ``dl_event`` (platform interrupt ``IrqPlatHelper`` of each core, event lines
  ``EvLineGroup0 + g``). Until ``dl_recovery`` is wired, the inputs from it are 0: a lock then stays in SYNC (no lock
  sequence ends it), and a held group is left only by its split, which clears it (case 9).
  The restore port of each core comes from ``dl_recovery`` directly, which selects the members
  of each group slot itself (*Rapid recovery unit*, Outputs to the cores and to dl_hmr).

Registers (page ``PageHmr``, 0x1020_1000)
-----------------------------------------

Module ``dl_hmr_regs``. Request valid/ready, response one cycle later; a write takes effect in the
cycle after it is accepted. Offsets without a register answer err; writes to read-only registers
are ignored without an error, as everywhere in the register map. ``try_only`` is ignored (nothing
blocks).

======  ================  ======  ===========  ==================================================
offset  name              access  reset        fields
======  ================  ======  ===========  ==================================================
0x000   ID                RO      444C_484D    "DLHM"
0x004   CONFIG            RO      build        [3:0] cores, [7:4] pairs, [11:8] triples,
                                               [20:16] fault-log depth
0x008   GROUP_STATUS      RO      0            [7:0] cores in a group, [15:8] helper cores,
                                               [23:16] cores of held groups
0x010   PAIR_MODE[k]      RW      0            at 0x010 + 4k, k < cores/2. [0] EN: the mode
                                               requested (dual); [1] ACTIVE (RO): pair k is
                                               in dual mode now; [5:4] SL_STATE (RO): 0 IDLE,
                                               1 ENTRY, 2 SYNC, 3 EXIT pending; [8] REJECTED
                                               (RO): the last request was rejected; [9]
                                               ABORTED (RO): the last entry was aborted
                                               (EN = 0 during ENTRY, or an uncorrectable
                                               backup word at the lock), cleared by the next
                                               accepted request; [16] HELD (RO): the pair is
                                               held after a mismatch
0x020   TRIPLE_MODE[k]    RW      0            at 0x020 + 4k, k < cores/3. [0] EN, [1] ACTIVE,
                                               [5:4] SL_STATE, [8] REJECTED, [9] ABORTED as
                                               for a pair; [18:16] OUTVOTED (RO): members
                                               flagged since the last accepted request or
                                               release, bit m = member m (core k + m *
                                               cores/3); [24] HELD (RO): the triple is held
                                               after two members differed
0x040   FAULT_STATUS      RW1C    0            [0] NOT_EMPTY (RO), [1] OVERFLOW (write 1
                                               clears): an event was lost, [12:8] COUNT (RO)
0x044   FAULT_HEAD        RO      0            oldest entry: [3:0] code (``dl_fault_e``),
                                               [10:8] core, [18:16] group slot, [24] MULTI:
                                               more than one core flagged, [27:25] MEMBERS
                                               (triple events): bit m = member m flagged in
                                               the event's cycle, [31] VALID
0x048   FAULT_STAMP       RO      0            cycle stamp of the oldest entry
0x04C   FAULT_POP         WO      0            write [0] = 1: remove the oldest entry (no
                                               effect when empty); reads 0
0x050   FAULT_OUT         RW1C    0            [g] ``fault_valid_o`` of group slot g; write 1
                                               clears
0x054   FAULT_CODE        RO      0            [4g+3:4g] ``fault_code_o`` of group slot g
0x058   IRQ_ENABLE        RW      0            [0] interrupt while a fault output is set,
                                               [1] interrupt while the log is not empty
0x060   SPLIT_STATUS      RO      0            [7:0] SAVED: helpers saved for a pending entry,
                                               [15:8] HELPER_IRQ: ``helper_irq_o``, [23:16]
                                               RETURNING: cores to be cleared once they sleep
0x080   SP[i]             RW      0            at 0x080 + 4i, i < cores: stack pointer of hart
                                               ID i (*Split-lock*); a write by core slot i
                                               marks a helper saved (non-zero, in ENTRY),
                                               makes an independent core returning
                                               (non-zero, otherwise) or serves the software
                                               re-synchronization of triple i
======  ================  ======  ===========  ==================================================

Assertions
----------

At the end of ``dl_hmr`` (Verilator, ``--assert``): every core belongs to at most one active group
and every group slot has at most one active group (one-hot membership); every member of a group
receives its main slot's bundle unchanged (fan-out identity); in a cycle where a pair's full check
fails no fetch valid, flush or debug handshake leaves the main slot, no kill except the forced
kill of a recovery clear, and a data request that leaves is cancelled; no data request valid
leaves a pair unless both copies present one; the same for a triple with two differing
members, and no data request valid from a held triple; a held group leaves its held state only
through ``group_release_i`` or with a clear of every member; a clear comes with a hold; helper
slots are idle and their slots grant nothing; the registered selects equal the decode of the
present mode and are one-hot; each slot's folded request valid equals its selected bundle's
(``dl_hmr_slot_out``, with its pass terms equal to the select without this unit's clear);
a held flop only while its group is active; while a sequence holds a group (``rec_hold_i`` or the lock) nothing but the
forced kill leaves its main slot; a slot's response only for an outstanding access, and no
overflow of the count; a returning core cleared only while independent, asleep and idle
(these and the clear-with-hold checks in ``dl_hmr_core_state``); no mismatch output or
split-lock flag in the cycle an exit is applied outside a release.
``dl_hmr_splitlock``: the helper interrupt only in ENTRY and only to an unsaved helper of the
pending kind; a lock only with every member asleep, saved and idle and the recovery unit idle;
ENTRY only with the slot's group inactive, SYNC only with the locked group active; never a pair
and a triple active in one slot; an entry only from the main core; every request decided exactly
once; states encoded. ``dl_hmr_regs`` asserts that a response holds until taken, ``dl_hmr_fault_log``
that nothing is pushed into a full log or popped from an empty one.

Not built yet
-------------

* The performance section of the reference paper (a grouped core splitting to run helper threads
  and re-grouping with the main core's state, the helpers' state abandoned) is served by the
  exit and entry above; it has no state machine of its own.
* Next release: hardware state save for split-lock entry (the helpers save in software).

What was run
------------

Before the split-lock state machines, outside the repository: every pair and every triple of
both presets formed through the host before FETCH_EN ran the top-level program with every
member's commits equal to Spike's trace of the main core's program, and one upset held a pair
(``FaultDualMismatch``).

With the split-lock state machines, the SP registers and the recovery-unit inputs (recovery
inputs tied to 0 in the cluster at the time):

* ``make lint-dl_hmr_lint.0 lint-dl_hmr_lint.1 lint-dl_cluster_lint.0 lint-dl_cluster_lint.1
  elab-dl_hmr_lint.0 elab-dl_hmr_lint.1 elab-dl_cluster_lint.0 elab-dl_cluster_lint.1
  lint-format lint-verible`` pass; ``test_sw_build`` passes.
* ``test_hmr_splitlock`` and ``test_hmr_splitlock_bm`` (``dv/hmr``, *Test plan*) pass. Four
  one-line faults were tried by hand and each made it fail: the exit clearing the main core as
  well as the helpers; the lock not waiting for the helpers' saves (caught by the module's
  assertion); the lock not waiting for an idle fetch port once that rule existed; no forced
  fetch kill in the first cycle of a lock.
* Top-level, both presets: ``test_top_smoke``, ``test_top_group_pairs``,
  ``test_top_group_triples``, ``test_top_upset_pair``, ``test_top_upset_triple`` pass with the
  mode-register expectations extended by ACTIVE (and the fault-log MEMBERS field).
  ``test_top_hmr_modes`` (and ``_bm``) passes with the model's mode-request cases 1 to 11
  (the host's split of a running pair is a split-lock exit).
* On a local merge with the recovery unit's and the verification branches (not in this
  branch): ``test_top_sl_mode_switch_triple``, ``_pair`` and ``_triple_bm`` ran the entry, the
  lock sequence, the section and the exit end to end with every core's exit value and the
  split-lock checks of the test passing (figures in *Budget*; those tests fail there only on
  checks outside this unit: the empty Spike traces they do not use, and the cluster model's
  missing SP and split-status registers; the board-mgmt entry exceeds the 450 cycles that the
  test also applies there). That run found a member receiving the answer to a fetch that only
  the main core had sent (the core's fetch assertion), fixed by the forced kill at the lock.
* With the event unit and the recovery unit wired: ``test_top_sl_barrier_dma``
  passes (a triple entered while every other core waits at barrier 0 and the DMA writes their
  stack buffers: the helpers' waits withdrawn by the helper interrupts and re-issued after the
  reload, the other cores' waits kept through the group, while the helpers are no effective
  participants of the barrier);
  ``test_top_sl_barrier_dma_bm`` passed every functional check and missed the 450 / 200-cycle
  figures, which the test then applied at board-mgmt too; the split-lock tests now check them
  at flow-offload only (*Known issues*).
* Not run: synthesis.

With the registered selects, the folded request valid and the pair's valid without a compare
(2026-12-19): ``make lint-dl_hmr_lint.0 lint-dl_hmr_lint.1
lint-dl_cluster_lint.0 lint-dl_cluster_lint.1 elab-dl_hmr_lint.0 elab-dl_hmr_lint.1
elab-dl_cluster_lint.0 elab-dl_cluster_lint.1 lint-format lint-verible`` pass;
``test_hmr_splitlock`` and ``test_hmr_splitlock_bm`` pass with the new assertions (selects
equal to the decode of the mode, folded valid equal to the selected bundle's, pass terms,
helper slots granting nothing, grants only to presented requests); at the top level
(flow-offload) ``test_top_smoke``, ``test_top_matmul`` (IPC 1.121), ``test_top_group_pairs``,
``test_top_group_triples``, ``test_top_upset_pair``, ``test_top_upset_triple``,
``test_top_rec_pair_out``, ``test_top_rec_triple_out``, ``test_top_rec_latency_pair`` (24
cycles), ``test_top_sl_mode_switch_triple`` (253 and 184 cycles) and the debug tests pass; the
board-mgmt top-level tests were not rerun. ``make synth-dl_hmr``: *Timing budget*.

With the request and hold gates, the decoded lock in the per-core hold flop and the hold and
clear budgets (2026-12-19): ``make lint-dl_hmr_lint.0 lint-dl_hmr_lint.1
elab-dl_hmr_lint.0 elab-dl_hmr_lint.1 lint-format lint-verible`` pass; ``test_hmr_splitlock``
and ``test_hmr_splitlock_bm`` pass with the new assertions (the registered hold equal to the
held state, the lock and the clear; the gates' membership flops equal to the membership; the
decoded lock equal to the lock a cycle later; no recovery clear without its hold; no triple
request without a presenting majority). At the top level, flow-offload, all 31 of
``test_top_group_pairs``, ``_triples``, ``test_top_upset_pair``, ``_triple``, the 17
``test_top_rec_*``, ``test_top_sl_barrier_dma``, ``test_top_sl_mode_switch_pair`` and
``_triple``, ``test_top_hmr_modes``, ``test_top_event_group``, ``test_top_wq_group``,
``test_top_debug_group_pair`` and ``_triple``, ``test_top_host`` and ``test_top_regs`` pass
(mode switch to a triple and back 249 and 170 cycles, the same as the RTL before this change
gives in the same test, to a pair 237 and 149, the barrier case 250 and 181; recovery, nothing
outstanding, dual 24 cycles worst, triple 26). Board-mgmt: the
22 ``_bm`` tests of the same groups pass but ``test_top_sl_barrier_dma_bm``, the listed
expected failure (its only error: back to independent 221 cycles against 200; entry 425
against 450). ``make BUILD=build-hmr3 SYN_THREADS=1 synth-dl_hmr``: *Timing budget*
(+14.7 ps, no failing endpoint). The zero-extended slot vectors came first, in a change of
their own that was linted (Verilator and slang, both presets) but not simulated alone; every
test above ran with them.

After the split into ``dl_hmr_slot_out`` and ``dl_hmr_core_state``, the registered compare
flags of the split-lock exit and the fault log, the compare's exemption in an exit's cycle and
the outvoted member's hold in the hold gate (2026-12-19): ``make lint-dl_hmr_lint.0
lint-dl_hmr_lint.1 lint-dl_cluster_lint.0 lint-dl_cluster_lint.1 elab-dl_hmr_lint.0
elab-dl_hmr_lint.1 elab-dl_cluster_lint.0 lint-format lint-verible`` pass (the first cluster lint found a combinational loop through the
recovery unit's release into the exemption, removed by exempting only exits outside a
release); ``test_hmr_splitlock``, ``test_hmr_splitlock_bm``, ``test_recovery_exit`` and
``test_recovery_exit_bm`` pass; at the top level, flow-offload, ``test_top_group_pairs``,
``test_top_group_triples``, ``test_top_upset_pair``, ``test_top_upset_triple``,
``test_top_hmr_modes``, ``test_top_sl_mode_switch_triple``, ``test_top_rec_latency_pair``,
``test_top_rec_latency_triple``, ``test_top_rec_triple_pipe``, ``test_top_debug_group_pair``
and ``test_top_debug_group_triple`` pass, and at board-mgmt ``test_top_hmr_modes_bm``,
``test_top_group_triples_bm`` and ``test_top_upset_triple_bm``. ``make perf_top_recovery``:
dual 24 cycles worst, triple 26 (target 30); ``make perf_top_mode_switch``: independent to
triple 271 cycles and back 182, to dual 245 and back 159 (targets 450 and 200). ``make
SYN_THREADS=1 synth-dl_hmr``: -9.8 ps, one failing endpoint (*Timing budget*). Not run: the
other board-mgmt top-level tests and the cluster synthesis; no test injects an upset into an exit's own cycle.
