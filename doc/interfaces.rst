Unit interfaces
===============

This document fixes every boundary between the units of ``dl_cluster``: the signals, the structs
that cross them, the handshake, ordering, latency and error behaviour. The structs themselves are
declared in ``dl_pkg`` (``rtl/pkg/dl_pkg.sv``), ``dl_core_pkg`` (``rtl/core/dl_core_pkg.sv``) and,
for the AXI4 and APB4 ports, by the macros of ``rtl/include/dl_typedef.svh``; their comments are
part of this specification. Every module takes its structs as type parameters whose defaults are
these package types, and one configuration parameter ``Cfg`` of type ``dl_cfg_t``.

Conventions
-----------

* ``clk_i`` and ``rst_ni`` (active-low, asynchronous assert) on every clocked module. Modules in the
  clk_fabric domain name them ``clk_fabric_i`` and ``rst_fabric_ni`` where both domains meet.
* valid/ready: a transfer happens in a cycle where both are high; valid and payload hold until then
  (AXI rule) unless the interface says an ungranted request may be withdrawn. The core's fetch
  request is withdrawn in a kill cycle and while the core is held.
* valid/gnt (data and scratchpad ports): combinational grant in the request cycle; an ungranted
  request may change or be withdrawn (the core withdraws it when the instruction is flushed).
* Slot order: where an interface carries two instructions or two writes, index 0 is the older.
* Widths named in the packages are used by name; no port is sized by a bare number.

Core (``dl_core``)
------------------

Parameters: ``Cfg``; types ``fetch_req_t`` / ``fetch_rsp_t`` (``dl_fetch_req_t`` /
``dl_fetch_rsp_t``), ``data_req_t`` / ``data_rsp_t`` (``dl_data_req_t`` / ``dl_data_rsp_t``),
``irq_t`` (``dl_irq_t``), ``dbg_req_t`` / ``dbg_rsp_t`` (``dl_dbg_reg_req_t`` /
``dl_dbg_reg_rsp_t``), ``backup_t`` (``dl_backup_t``), ``restore_t`` (``dl_restore_t``),
``trace_t`` (``dl_trace_t``).

=========================  ====  ==========================================================
port                       dir   meaning
=========================  ====  ==========================================================
``clk_i``, ``rst_ni``      in    core clock (gated per logical core outside), reset
``clear_i``                in    synchronous clear: every flop that can change timing or
                                 outputs returns to its reset value (predictors included);
                                 register file and CSRs are architectural and are restored
``hold_i``                 in    freeze: no fetch or data request leaves, nothing commits;
                                 responses arriving while held may be dropped (a hold is
                                 always followed by ``clear_i``)
``fetch_enable_i``         in    out of reset or clear, fetch starts at ``boot_addr_i`` once
                                 this is high; it has no effect later
``boot_addr_i``            in    boot address (32 bits)
``hart_id_i``              in    ``mhartid`` value (logical core ID, remapped in a group)
``fetch_req_valid_o``      out   fetch request (valid/ready), ``fetch_req_o``: 8-byte
``fetch_req_o``            out   aligned address
``fetch_req_ready_i``      in
``fetch_kill_o``           out   discard every accepted fetch whose response is pending
``fetch_rsp_valid_i``      in    fetch response, in order, ``fetch_rsp_i``: 64 bits + err
``fetch_rsp_i``            in
``icache_flush_o``         out   fence.i: one-cycle pulse, invalidates L0 and L1
``data_req_valid_o``       out   data request (valid/gnt), ``data_req_o``
``data_req_o``             out
``data_gnt_i``             in    combinational grant
``data_cancel_o``          out   late in the grant cycle: no side effect (PMP, trap, check)
``data_rsp_valid_i``       in    one response per granted request, in order
``data_rsp_i``             in
``irq_i``                  in    level interrupts: software, timer, external, platform[15:0]
``debug_halt_req_i``       in    halt request (level, held until ``debug_halted_o``)
``debug_resume_req_i``     in    resume request (level, held until running)
``debug_halted_o``         out   in debug mode
``dbg_reg_req_valid_i``    in    register access while halted (valid/ready)
``dbg_reg_req_i``          in
``dbg_reg_req_ready_o``    out
``dbg_reg_rsp_valid_o``    out   response, one per request, in order
``dbg_reg_rsp_o``          out
``backup_o``               out   state-backup report every cycle (``dl_backup_t``), from
                                 registers: the commits of the cycle before (*Backup
                                 report timing* below)
``restore_valid_i``        in    restore write this cycle (only while held, after a clear;
                                 ``hold_i`` stays high for at least one cycle after the last
                                 write with ``csr_we``)
``restore_i``              in
``sleep_o``                out   registered: in WFI, the clock may be gated
``wake_o``                 out   combinational from inputs and stable state: an enabled
                                 interrupt or a debug request is pending (ungate the clock)
``trace_o``                out   ``trace_t [1:0]`` commit trace, verification only
=========================  ====  ==========================================================

Timing: the data request leaves from the EX/MEM register; the scratchpad grants in the same cycle
(MEM) and returns load data in the next (WB). ``data_cancel_o`` comes from the PMP check and from
the trap of an older instruction, late in MEM. Uncached (fabric) and peripheral accesses issue alone
and block until their response, so their errors are precise. The core checks the region of every
fetch address: outside the fabric region it does not send the fetch and marks the instruction with
an instruction access fault; PMP execute permission is checked on the PC before issue.

Inside the core the front end (``dl_core_frontend``: IF and AL) and the back end meet at
``dl_core_pkg::fe_instr_t [1:0]`` with a two-bit ``issue`` return (bit 0 consumes slot 0; bit 1,
only with bit 0, consumes slot 1), ``redirect_t`` from the back end (effective next cycle, discards
everything the front end holds) and ``bp_update_t`` (predictor training from EX).

Instruction cache (``dl_l0``, ``dl_l1``)
----------------------------------------

``dl_l0`` serves the core's fetch port above, one 64-bit block a cycle on a hit with one-cycle
latency. ``icache_flush_o`` of the slot invalidates its L0 and the L1 (flash-invalidate of valid
bits, effective for every lookup from the next cycle). A line whose refill was in flight when the
invalidate came is delivered to the waiting L0 requests but is not allocated in either level. The
L0/L1 port is internal to the instruction-cache unit and specified in its microarchitecture
document. ``dl_l1`` refills through one fabric source port (below), the missed beat first: one AXI
INCR read burst per line from beat 0, or two on the same ID (the missed beat to the end of the
line, then beat 0 up to it), the MSHR index in the AXI ID.

Fabric source ports (into ``dl_fabric``)
----------------------------------------

Two kinds, both in the clk_core domain:

* Burst sources (L1 refill, each DMA channel): AXI4 structs ``dl_src_req_t`` / ``dl_src_resp_t``
  declared by ``DL_CLUSTER_TYPEDEFS``: master data width, 40-bit address (the source drives the full
  40-bit address; the fabric does not rewrite it), ``FabSrcIdBits`` of ID local to the source.
  INCR bursts of at most ``MaxBurstBeats`` beats that never cross 4 KiB; the source sets no QoS
  (the fabric's regulators drive AxQOS). Responses in order per local ID.
* Word sources (uncached core-slot accesses, one per slot; the debug module's bus master): the data
  port protocol of ``dl_data_req_t`` / ``dl_data_rsp_t`` with valid/gnt and no cancel (the data
  router sends only accesses whose cancel has passed). At most one outstanding per source. The
  fabric forms the 40-bit address as ``{fabric_upper_bits, addr[30:0]}``; an AXI SLVERR or DECERR
  becomes ``err``.

Data router (``dl_data_router``, one per core slot)
---------------------------------------------------

Upstream: the core data port. Downstream: a scratchpad port (``dl_spm_req_t`` with the slot's
QoS class, valid/gnt/cancel, response the cycle after the grant), a register-bus requester port
(``dl_reg_req_t`` valid/ready, ``dl_reg_rsp_t`` valid), and a fabric word-source port. Decoding by
``dl_pkg::dl_decode_region``; a hole, a misaligned-to-region access or an AMO outside the
scratchpad answers ``err`` without reaching any target. Register and fabric requests leave one
cycle later, registered, after their cancel is known. Responses return to the core in request
order.

Scratchpad (``dl_spm``)
-----------------------

``dl_spm_ports(Cfg)`` requester ports in this order: core slots ``0 .. NumCores-1``, DMA word ports,
then slave lanes 0 and 1 (the debug module's memory access is merged ahead of lane 0). Each port:
``req_valid``, ``dl_spm_req_t``, ``gnt`` (same cycle), ``cancel`` (late, grant cycle), ``rsp_valid``
and ``dl_spm_rsp_t`` exactly one cycle after the grant for every access, sub-word stores and AMOs
included (the read half of a read-modify-write returns in that cycle; the bank stays busy one more
cycle for the write). Responses are therefore in order per port. Bank = word address mod NumBanks.
LR/SC reservations are kept per logical core (core-slot port index); ``resv_clear_i`` (one bit per
logical core, from recovery and mode change) clears them. Arbiter configuration (class weights,
urgent-grant limit, aging threshold) comes from ``dl_cluster_ctrl``; per-class grant and wait
counters are a register target (page ``PageSpm``).

Register bus (``dl_periph_xbar`` and targets)
---------------------------------------------

Requesters (``dl_reg_srcs(Cfg)``, index in ``src``): core slots ``0 .. NumCores-1``, slave-port
register path ``NumCores`` (every register access from the slave port, one 32-bit word at a time,
low word of a 64-bit beat first), a second slave index ``NumCores + 1`` reserved, debug module
``NumCores + 2``. Targets: one per page of ``dl_page_e``; the page ``PageCoreAlias`` is decoded by the
crossbar into the owning target (event unit, work queues, interrupt controller) with ``src`` naming
the core. ``dl_reg_req_t`` carries the offset inside a page; the page index (address bits 19:12)
travels beside it on a port of its own, and a target reached through the alias page sees an
alias flag beside the request. Requester side: ``dl_reg_req_t`` valid/ready and ``dl_reg_rsp_t``
valid. Target side: the
same structs, request valid/ready, response valid/ready, responses in any order across requesters
and in order per requester. A blocking read (work-queue pop, barrier arrive-and-wait, wait for
event) holds only its requester's response. A page with no target answers ``err``.

Cluster control (``dl_cluster_ctrl``)
-------------------------------------

A register target driving: per-core fetch enable and boot address, per-core QoS class, the
AxQOS-to-class map of the slave lanes, the scratchpad arbiter's class weights, urgent-grant limit
and aging threshold, the fabric upper address bits (``AxiAddrBits - 31`` bits), an L1 invalidate
pulse, the host interrupt status/enable/clear over the cluster's interrupt sources, and read-only
identification and configuration registers. Its register map is in the registers document.

Blocking reads, park and withdraw
---------------------------------

This protocol is shared by every register target that holds a read (``dl_wq``: blocking pop;
``dl_event``: barrier arrive-and-wait, wait for event, and nothing else), by the recovery unit
and by the cluster's clock gating. It is specified once here; the units' documents refer to it.

*Blocking read.* A read with ``try_only = 0`` from a core-slot requester (``src < NumCores``) to a
blocking register. If the target can answer it at once it does; otherwise it *parks* the read: the
request is accepted, the requester's response is held back, and every other requester keeps full
access to the target. A read from any other requester (slave path, debug module) or with
``try_only = 1`` never parks: it is answered at once, with the target's empty or not-ready
value. A requester has at most one access outstanding (register bus), so a target parks at most
one read per requester.

*Park.* Each blocking target drives ``park_o[NumRegSrcs]``, a register: bit ``s`` is 1 while the
target holds a parked read of requester ``s`` whose response will not be valid in this cycle or
the next. A target that decides to answer a parked read therefore clears ``park_o[s]`` at least
one cycle before the response leaves it (a registered response after the clear satisfies this).
``dl_cluster`` ORs the targets' park vectors into ``reg_park[s]`` and gates core slot ``s``'s
clock with it: the slot's clock-gate enable becomes ``(!sleep && !reg_park[s]) || wake ||
fetch_busy[s]`` (open in reset, as today), where ``fetch_busy[s]`` is 1 while the slot's fetch
port has a request or a kill or the L0 owes it a response: a stalled core's front end keeps
fetching until its buffer is full, and neither an acceptance nor a response may fall in a
gated cycle. A parked core therefore sleeps with its clock gated through the clock-gate
wrapper and the existing sleep and wake handshake; its clock runs again in the cycle ``park``
falls, before the response reaches it. In a group the enable of the main slot fans out to every
member (redundancy unit), so the members sleep and wake in the same cycle.

*Withdraw.* Each blocking target takes ``withdraw_i[NumRegSrcs]``, a level. While
``withdraw_i[s]`` is 1, a parked read of ``s`` is answered within two cycles with ``rdata =
dl_pkg::RegRetryValue``, ``err = 0`` and no side effect (nothing dequeued, no barrier arrival
counted, no event consumed), and ``park_o[s]`` falls as above. A read that the target satisfies
in the same cycle as the withdraw is answered with its real data and its side effect: withdraw
never loses or duplicates a response, and never turns a satisfied read into a retry. A read
that arrives while ``withdraw_i[s]`` is 1 is not parked: it is answered at once (data if it can
be satisfied, else the retry value). ``dl_cluster`` drives ``withdraw_i[s] =
recovery_withdraw[s] || slot_out[s].wake`` for core slots and 0 for the other requesters:

* the recovery unit withdraws the main slot's parked read while it drains a group
  (*Redundancy and recovery*), so that the drain ends;
* a pending enabled interrupt or debug request of the slot's (logical) core withdraws its parked
  read, so that the interrupt is taken: the split-lock helper interrupt wakes a helper that waits
  at a barrier or for an event, and any interrupt wakes a core that waits for a pop. The core
  takes the interrupt after the load has completed with the retry value.

Software therefore re-issues a blocking read that returned ``RegRetryValue`` (each target's
register map says how it tells a retry from data: a barrier and an event wait never return that
value otherwise; a pop's status register tells). A retry answered from the recovery unit's
replay log after a rollback is re-issued by the same software loop.

Event lines and host interrupt sources
--------------------------------------

``dl_event`` has ``NumEventLines`` (32) event lines; each is a one-cycle pulse into every
logical core's event buffer under that core's mask. Line numbers are constants of ``dl_pkg``:

=========  ================================================================================
lines      source
=========  ================================================================================
0 .. 7     software events (``dl_event`` register writes by cores and the host)
8 .. 11    ``dl_dma`` channel ``ch``: a descriptor ended (any status), ``dma_event_o[ch]``
12 .. 19   ``dl_wq`` queue ``q``: became non-empty or crossed its high watermark upward,
           ``wq_event_o[q]``
20 .. 23   ``dl_hmr`` group slot ``g``: a mode change or a recovery of the group ended,
           ``group_event_o[g]``
24 .. 31   reserved, 0
=========  ================================================================================

Interrupts to the cores (``dl_irq_t`` of core slot ``s``, driven by ``dl_event`` into
``slot_in[s].irq``; the redundancy unit fans the main slot's out to a group):
``software`` (MSIP of ``s``), ``timer`` (mtime >= mtimecmp[s]), ``external`` (the interrupt
controller's target ``s`` has a pending line above its threshold), and ``platform[i]`` =
mip[16 + i]:

=====================  =========================================================================
platform bit           source
=====================  =========================================================================
``IrqPlatHelper``      ``dl_hmr`` ``helper_irq_o[s]`` (level): the split-lock state machine asks
(0)                    core ``s`` to save its state and join a group
``IrqPlatRecovery``    ``dl_recovery`` ``sw_recovery_irq_o[s]`` (level): software
(1)                    re-synchronization of the triple whose main core is ``s``
``IrqPlatEvent`` (2)   ``dl_event``: core ``s``'s event buffer AND mask is not zero
other bits             0
=====================  =========================================================================

Interrupts, events and software interrupts address logical cores. While core ``c`` is a helper in
a group its slot's inputs are not used (the fan-out gives it the main slot's), so what is
addressed to it stays pending in ``dl_event`` and reaches it once it is independent again; what is
addressed to the group's main core reaches every member in the same cycle.

Host interrupt sources (``irq_source_i`` bits of ``dl_cluster_ctrl``, constants ``HostIrq*``):
0 ``dl_hmr``, 1 ``dl_recovery``, 2 ``dl_wq`` (watermark or overflow), 3 ``dl_dma`` (descriptor
error or completion, where enabled), 4 ``dl_event`` (its host event buffer AND mask is not
zero); each is a level from its unit.

Work-queue push port
--------------------

The slave port decodes the push page ``PageWqPush`` (slave offset ``0x21_0000``, not on the
register bus): queue ``q`` takes pushes at offsets ``WqPushWindow * q`` to ``WqPushWindow *
(q + 1) - 8``. Every beat of an INCR write burst whose address falls there, with all eight strobes
set, is one push of its 64-bit data into queue ``offset / WqPushWindow``; the beat's own address
chooses the queue, so a burst may run across windows. ``dl_fabric`` passes pushes to ``dl_wq``
on ``push_valid`` / ``push_ready`` with ``dl_wq_push_t``, one per core cycle sustained, and
``dl_wq`` answers each accepted push in the next cycle with ``push_rsp_valid`` and
``push_rsp_err`` (queue full or disabled, or no such queue: the push is dropped), in order. The
slave port answers the burst with one B response: SLVERR if any beat was dropped or had
incomplete strobes, OKAY otherwise. Reads of the push page answer SLVERR; cores reach it only
as a hole.

Redundancy and recovery
-----------------------

The commit and rollback contract is the architecture's: ``dl_backup_t`` leaves every core every
cycle; ``dl_hmr`` compares every core output, the backup port included; each backup set in
``dl_recovery`` shadows one main core from the voted or checked copy; on a mismatch the group is
held (``hold_i``), drained, cleared (``clear_i``), restored through ``restore_i`` (two register words
a cycle, CSRs and PC in parallel) and released. The units' documents give the detail.

Backup report timing. The core drives ``backup_o`` from a register: the report of cycle ``t``
describes the commits of cycle ``t - 1`` (register writes, machine state after them, next PC,
``mem_retire``). The redundancy unit compares it in cycle ``t`` like every other output, so the
pair's full check starts from flops except ``data_cancel`` and ``wake``. The recovery unit writes
a backup word in cycle ``t`` only when that cycle's compare passed (dual) or from the voted copy
(triple); a mismatch in cycle ``t`` freezes the backup set before the report of cycle ``t`` is
written. The state a rollback restores is therefore the state after the last commit whose
report was checked, and the replay log holds exactly the accesses of the instructions after it:
an entry is created when an access leaves the group (granted and not cancelled at the main
slot) and retired by a report with ``mem_retire``. The core guarantees that an instruction with a
granted, uncancelled access leaves WB only by its commit or by its own trap (an interrupt or a
debug halt is never taken in its place).

Replay. After a rollback the members re-execute from the backup's next PC; their first data
accesses are those of the log, in order. The recovery unit answers each from its entry (grant in
the request cycle, response in the next, as the scratchpad would) and does not forward it; an
access whose address, write flag, byte enables, write data or AMO differs from its entry is a
fault (``FaultReplay``) and starts the sequence again. Once the log is empty accesses are
forwarded again. A withdrawn read's retry value is an ordinary logged response.
