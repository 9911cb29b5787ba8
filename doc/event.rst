Event unit and interrupt controller (``dl_event``) microarchitecture
====================================================================

``dl_event`` gives the cores of the cluster their interrupt inputs and their synchronization
primitives: a platform interrupt controller for the 64 external lines, the machine timer, the
inter-core software interrupts, hardware barriers, and a per-core event buffer with a blocking
wait. It follows the reference paper's event unit (section "Cluster architecture": a core reads a
barrier register and receives its response only once every participant has read it; the unit
masks and forwards interrupts to the cores) and its split-lock section (the helper interrupt
reaches a core through the event unit and wakes it even while it waits at a barrier). Its two
register pages, ``PageEvent`` (0x3) and ``PageIrqCtrl`` (0x4), and the per-core alias page are
specified in *Registers* below and summarized in the registers document.

The shared protocols it implements are those of *Unit interfaces*: *Register bus*, *Blocking
reads, park and withdraw*, and *Event lines and host interrupt sources*.

.. contents::
   :local:

Files
-----

File list ``rtl/event/event.f`` (reads ``rtl/pkg/pkg.f`` and ``rtl/common/common.f``). Lint and
elaboration wrapper ``lint/dl_event_lint.sv``, registered in ``dv/event/unit.mk``.

=======================  ==========================================================================
module                   function
=======================  ==========================================================================
``dl_event_pkg``         register offsets and fields of both pages, claim and info encodings
``dl_event``             top: the two page targets, the core interrupt outputs (registered) and
                         the host interrupt
``dl_event_page``        target of page ``PageEvent``: request register, decode (page and alias
                         window), barriers, event buffers and masks (the host's too), parked
                         reads, withdraw
``dl_event_rsp``         per-requester response registers of the event page and the round-robin
                         choice of the one response that leaves per cycle
``dl_event_timer``       ``mtime``, ``mtimecmp`` and ``msip`` per core; timer and software
                         interrupts (registered)
``dl_event_plic``        target of page ``PageIrqCtrl``: request register, gateways (pending,
                         claimed), priorities, enables, thresholds, claim and complete
``dl_event_plic_tree``   the pipelined highest-priority search of one target (two register stages)
=======================  ==========================================================================

The unit is one module with two target ports (one per page); the alias page reaches the same two
ports (the crossbar sets ``alias`` and ``src``). The two pages share no state except through the
interrupt outputs, so their targets are separate sub-blocks.

Ports
-----

Parameters: ``Cfg`` (``dl_cfg_t``: ``NumCores``, ``NumBarriers``, ``NumIrqLines``,
``NumIrqPrio``, ``DmaChannels``, ``NumQueues``), ``reg_req_t`` / ``reg_rsp_t``
(``dl_reg_req_t`` / ``dl_reg_rsp_t``), ``irq_t`` (``dl_irq_t``). ``N = NumCores``, ``S =
dl_reg_srcs(Cfg)`` register requesters, ``G = N/2`` group slots. Elaboration fails unless
``dl_cfg_valid(Cfg)``, ``NumIrqLines = 64``, ``NumIrqPrio = 8``, ``DmaChannels <= 4``,
``NumQueues <= 8`` and ``G <= 4`` (the event-line ranges of *Unit interfaces*).

==========================  ====  ======================  ===========================================
port                        dir   type                    meaning
==========================  ====  ======================  ===========================================
``clk_i``, ``rst_ni``       in    logic                   clk_core (ungated), reset
*page PageEvent*
``ev_req_valid_i``          in    logic                   request valid/ready; ``ev_req_ready_o`` is
``ev_req_ready_o``          out   logic                   always 1 (one access per requester)
``ev_req_i``                in    reg_req_t
``ev_req_alias_i``          in    logic                   the request came through the alias page
``ev_rsp_valid_o``          out   logic                   response valid/ready, any order across
``ev_rsp_ready_i``          in    logic                   requesters
``ev_rsp_o``                out   reg_rsp_t
*page PageIrqCtrl*
``ic_req_valid_i``          in    logic                   request valid/ready
``ic_req_ready_o``          out   logic
``ic_req_i``                in    reg_req_t
``ic_req_alias_i``          in    logic                   the request came through the alias page
``ic_rsp_valid_o``          out   logic                   response valid/ready, in order
``ic_rsp_ready_i``          in    logic
``ic_rsp_o``                out   reg_rsp_t
*blocking reads*
``park_o``                  out   logic [S]               requester s has a parked read (register)
``withdraw_i``              in    logic [S]               withdraw the parked read of s (level)
*group state*
``core_helper_i``           in    logic [N]               core c is a helper in a group (``dl_hmr``)
*sources*
``irq_i``                   in    logic [64]              external lines, synchronized, level
``helper_irq_i``            in    logic [N]               split-lock helper interrupt of core c
``sw_recovery_irq_i``       in    logic [N]               software re-synchronization of core c
``dma_event_i``             in    logic [DmaChannels]     pulse: a descriptor of channel ch ended
``wq_event_i``              in    logic [NumQueues]       pulse: queue q event
``group_event_i``           in    logic [G]               pulse: mode change or recovery of group g
*core interrupts*
``irq_o``                   out   irq_t [N]               interrupt inputs of core slot s, all flops
*host interrupt*
``irq_host_o``              out   logic                   host buffer AND mask not zero (flop)
==========================  ====  ======================  ===========================================

``park_o`` and ``withdraw_i`` have one bit per register requester; only the core-slot bits
(``s < N``) can be 1 in ``park_o``.

Addressing: logical cores and slots
-----------------------------------

Every per-core resource (event buffer, event mask, ``msip``, ``mtimecmp``, interrupt-controller
target, barrier participant) belongs to a *logical core*, numbered like its core slot. A core in
independent mode is logical core ``c`` and reaches the unit from slot ``c`` (``src = c``). A group
is one logical core, its main core's: it reaches the unit from the main slot, and the redundancy
unit's fan-out gives every member ``irq_o`` of the main slot, so what is addressed to the group
reaches every member in the same cycle. A helper is not a logical core while its group exists:
``irq_o`` of its slot keeps its pending state (nothing is cleared or consumed by the group), and
it is delivered when the core is independent again. The unit does three things for helpers
(``core_helper_i[c]``):

* a parked read of slot ``c`` is withdrawn as by ``withdraw_i[c]`` (retry value, no side effect),
  so that a read parked when the group formed neither counts at a barrier nor consumes an event;
* a helper is not a barrier participant: the *effective* participant mask of a barrier is
  ``BAR_MASK & ~core_helper``, so a barrier of every core completes with the logical cores that
  exist;
* nothing else changes: its event buffer keeps collecting events, its interrupt-controller target
  keeps its pending line, its timer and software interrupts stay as they are.

Interrupt outputs
-----------------

``irq_o[s]`` is the ``dl_irq_t`` of core slot ``s``, every field from a flop of this unit (the
core's interrupt inputs are timing critical, see *Core*, Timing):

==============================  =====================================================================
field                           source
==============================  =====================================================================
``software``                    ``msip[s]`` (MSIP register of logical core ``s``)
``timer``                       ``mtime >= mtimecmp[s]``, 64-bit unsigned compare, registered
``external``                    the interrupt-controller target ``s`` presents a line whose priority
                                is above ``THRESHOLD[s]`` (search result, registered)
``platform[IrqPlatHelper]``     ``helper_irq_i[s]``, registered
``platform[IrqPlatRecovery]``   ``sw_recovery_irq_i[s]``, registered
``platform[IrqPlatEvent]``      ``(EV_BUFFER[s] & EV_MASK[s]) != 0``, registered
other ``platform`` bits         0
==============================  =====================================================================

The helper interrupt wakes a helper-to-be that sleeps in WFI (its ``wake`` opens the clock gate)
or that waits at a barrier or for an event: ``withdraw_i`` of its slot includes the slot's
``wake``, so the parked read is answered with the retry value and the core then takes the
interrupt.

Latencies (cycle ``t`` is the first cycle the named input is 1):

* external line: ``irq_i[l]`` (after the top's two-flop synchronizer) in cycle ``t``; pending in
  ``t + 1``; first search stage in ``t + 2``; ``irq_o[s].external`` in ``t + 3``. From the
  asynchronous pin ``irq_i`` of the cluster add the two synchronizer flops: 5 to 6 clk_core
  cycles pin to core input.
* helper, recovery interrupt: ``irq_o`` in ``t + 1``.
* timer: ``irq_o[s].timer`` is 1 in the cycle after the first cycle with ``mtime >= mtimecmp[s]``;
  a write of ``mtimecmp`` executed in cycle ``e`` acts on ``timer`` in ``e + 2``.
* software interrupt: a write of MSIP executed in cycle ``e`` sets ``irq_o[s].software`` in
  ``e + 1``.
* event: an event line pulse in cycle ``t`` is in the event buffer in ``t + 1`` and in
  ``irq_o[s].platform[IrqPlatEvent]`` in ``t + 2``; likewise in the host's buffer in ``t + 1``
  and in ``irq_host_o`` in ``t + 2``.

Register access pipeline
------------------------

Both targets register every accepted request (cycle ``a``: handshake at the target port) and
execute it in the next cycle ``e = a + 1``: reads are evaluated and writes take effect at the end
of ``e`` (visible from ``e + 1``). A response answered at once leaves the target in ``e + 1``
at the earliest, so the crossbar delivers it to the requester in ``e + 2``. The request
register keeps the unit's decode, the interrupt controller's claim validation and the barrier
compare off the crossbar's combinational request path.

* ``PageIrqCtrl``: one request register and one response register; a request is accepted while
  the request register is empty or executes in that cycle, and it executes when the response
  register is empty or its response leaves in that cycle. Nothing on this page blocks; responses
  are in acceptance order.
* ``PageEvent``: the request register executes every cycle (``ev_req_ready_o = 1``): each
  requester has at most one access outstanding, so its response register is always free when its
  request executes (asserted). Each requester ``s`` has a response register (``dl_event_rsp``);
  one response leaves per cycle, chosen round-robin among the requesters whose response is
  ready: a pointer starts at requester 0 and after each response moves to one past the requester
  served (``dl_rr_arb``). A response answered at once is ready in ``e + 1``; a parked read
  answered in cycle ``r`` is ready in ``r + 2`` (``park_o`` falls in ``r + 1``, the protocol's
  one cycle before the response).

Both pages: registers are 32 bits and take byte enables (a write changes only the enabled bytes
of a RW register; a WO or W1C register acts on the enabled bytes). An offset without a register
answers ``err = 1``; a write to a RO register is ignored and answered ``err = 0``; WO registers
read 0; ``try_only`` matters only for the blocking registers. Writes answer ``rdata = 0``.

Blocking reads: barrier wait and event wait
-------------------------------------------

Two registers block: ``BAR_WAIT[b]`` and ``EV_WAIT``. A read of one of them from core slot ``c``
(``src = c < N``) with ``try_only = 0`` is *blocking*; any other read of them (slave path, debug
module, ``try_only = 1``) is *non-blocking*. Park state per core slot: parked or not, and the
register it waits on (barrier ``b`` or its own event buffer). ``park_o[c]`` is a flop, 1 from the
cycle after the read executes until the cycle after it is answered.

Withdraw: in a cycle ``r`` where the parked read of ``c`` is not satisfied and ``withdraw_i[c]``
or ``core_helper_i[c]`` is 1, the read is answered with ``rdata = RegRetryValue`` (0xFFFF_FFFF),
``err = 0``, and nothing else happens (the barrier arrival is removed, no event is consumed).
A read satisfied in the same cycle is answered with its real data and its side effect. A blocking
read that executes while ``withdraw_i[c]`` or ``core_helper_i[c]`` is 1 is not parked: it is
answered at once, with its data if it can be satisfied in that cycle, else with the retry value.
Withdraw to retry response: ``withdraw_i`` high in cycle ``r`` (combinational into the park
state), ``park_o`` low in ``r + 1``, the retry response ready in ``r + 2``. The retry value is
never a real answer of either register (a barrier answers 0; an event wait answers event lines
0..23, never bit 31).

Software loop (both registers): ``do { v = read(reg); } while (v == 0xFFFF_FFFF);`` with the
interrupt taken in between when the retry came from a wake.

Barriers
~~~~~~~~

``Cfg.NumBarriers`` barriers. Barrier ``b`` has a participant mask ``BAR_MASK[b]`` of logical
cores and an arrival set ``ARRIVED[b]``, the cores whose blocking read of ``BAR_WAIT[b]`` is
parked (it is not separate state: an arrival is a parked read). Its effective mask is ``E[b] =
BAR_MASK[b] & ~core_helper``. In every cycle, with ``A`` the arrival set including the read that
executes in this cycle (if it is an arrival at ``b``):

  barrier ``b`` *completes* when ``A != 0`` and ``E[b] & ~A == 0``.

(An arrival is always a core of ``E[b]``, so with ``E[b] != 0`` this is "every effective
participant has arrived"; a write that leaves ``E[b]`` empty releases the parked arrivals.)

On completion every core in ``A`` is answered with ``rdata = 0`` in that cycle (the executing
read at once, ready in ``e + 1``; the parked reads ready in ``e + 2``, all their ``park_o`` bits
falling together in ``e + 1``), and the arrival set is empty from the next cycle (a new round
starts). A completion can also be caused without a read by a write of ``BAR_MASK`` or a change of
``core_helper``; parked arrivals of cores that are no longer in the mask are released with the
others.

A read of ``BAR_WAIT[b]`` executed in cycle ``e``:

==========================================  =====================================================
requester and state                         answer
==========================================  =====================================================
core ``c`` with ``E[b][c] = 0``             at once, ``err = 1``, ``rdata = 0``; no arrival
core ``c`` in ``E[b]``, the read completes  at once, ``rdata = 0``; releases the parked arrivals
the barrier (any ``try_only``, any
withdraw)
core ``c`` in ``E[b]``, blocking, not       parked (arrival counted) until completion or
completing, no withdraw                     withdraw
core ``c`` in ``E[b]``, otherwise           at once, ``RegRetryValue``; no arrival
(withdraw or helper high, or
``try_only = 1``)
slave path or debug module                  at once, ``RegRetryValue``; no side effect
==========================================  =====================================================

Only one request executes per cycle on the event page, so at most one arrival happens per cycle;
several barriers may complete in the same cycle (after a mask write, only the written one).

Release latency: the last arrival accepted in cycle ``a`` executes (completes the barrier) in
``e = a + 1``. Its own response is ready in ``e + 1``; every parked participant's ``park_o``
falls in ``e + 1`` (so every sleeper's clock gate opens in the same cycle), and their responses
are ready in ``e + 2`` and leave the target one per cycle in round-robin order, the ``P``-th in
``e + 1 + P`` at the earliest (``P`` parked participants, fewer than ``N``). The crossbar adds one
cycle, the data router and the core's load completion follow (*Interconnect*, *Core*); the time
from the completing read to the last sleeper's first fetch is measured at the top level.

Event buffers and masks
~~~~~~~~~~~~~~~~~~~~~~~

Each logical core ``c`` has a 32-bit event buffer ``EV_BUFFER[c]`` and mask ``EV_MASK[c]``. The
32 event lines (``NumEventLines``, numbered as in *Unit interfaces*) are one-cycle pulses:

=========  =========================================================================================
lines      source
=========  =========================================================================================
0 .. 7     software events: a write of ``EV_TRIGGER`` with ``[7:0]`` lines and ``[23:16]`` cores
           pulses those lines into the buffers of those logical cores (in the execute cycle)
8 .. 11    ``dma_event_i[ch]`` into line ``8 + ch`` of every core's buffer (``ch < DmaChannels``)
12 .. 19   ``wq_event_i[q]`` into line ``12 + q`` of every buffer (``q < NumQueues``)
20 .. 23   ``group_event_i[g]`` into line ``20 + g`` of every buffer (``g < G``)
24 .. 31   reserved, never set
=========  =========================================================================================

Line numbers past the configuration's channels, queues and group slots are never set. Per cycle
``EV_BUFFER[c] <= (EV_BUFFER[c] & ~consumed[c] & ~cleared[c]) | pulses[c]``: a pulse in the cycle
of a consumption or clear stays in the buffer (it is a new occurrence). The buffer records every
line; the mask selects what wakes a wait and what raises ``IrqPlatEvent``.

A read of ``EV_WAIT`` of core ``c`` (own block of the alias page, or ``EV_WAIT`` in core ``c``'s
block of the event page) executed in cycle ``e``, with ``V = EV_BUFFER[c] & EV_MASK[c]`` (register
values of cycle ``e``):

* ``V != 0``: answered at once with ``rdata = V``; the bits of ``V`` are cleared from the buffer
  (consumed), whoever the requester is;
* ``V == 0``, blocking read by core ``c`` itself (``src = c``), no withdraw: parked; in the first
  cycle ``r`` with ``V != 0`` (register values of ``r``), answered with ``V`` and ``V`` consumed;
* otherwise: at once, ``RegRetryValue``, nothing consumed.

A blocking read of ``EV_WAIT`` of another core than the requester is non-blocking. In a cycle
where a non-blocking ``EV_WAIT`` of core ``c`` executes while core ``c`` is parked on its own wait,
the executing read is served and the parked one is evaluated again in the next cycle, so every
event is returned by one read only. Event to wait response: a pulse in cycle ``t`` is in the
buffer in ``t + 1``, the parked wait is answered in ``t + 1``, ``park_o`` falls in ``t + 2``,
the response is ready in ``t + 3``.

Host event buffer
~~~~~~~~~~~~~~~~~

The host has an event buffer ``EV_HOST_BUFFER`` and mask ``EV_HOST_MASK`` of its own, so that
firmware can notify the host (a doorbell) and the host can be interrupted by the hardware event
lines. It receives the hardware lines 8 .. 23 like every core's buffer and the software lines of
an ``EV_TRIGGER`` write with bit 24 set; ``EV_HOST_CLEAR`` (write 1) clears bits, in the same
cycle rule as a core's buffer (a pulse in the cycle of a clear stays). Nothing else consumes it:
the host has no blocking wait. ``irq_host_o`` is ``(EV_HOST_BUFFER & EV_HOST_MASK) != 0``,
registered; it drives cluster control's source ``HostIrqEvent`` (bit 4 of ``IRQ_STATUS``, sticky
there): the host clears the buffer bits first, then the status bit.

Timer and software interrupts (``dl_event_timer``)
--------------------------------------------------

``mtime`` is a 64-bit counter that increments by one in every clk_core cycle (400 MHz at
flow-offload; there is no prescaler) except a cycle in which one of its halves is written:
then the written half takes the written value, the other half keeps its value, and counting goes
on from there in the next cycle. The high half carries from a registered flag (the low half equal
to 0xFFFF_FFFE), so the counter is two 32-bit incrementers. Reading the 64-bit value takes two
reads; software reads HI, LO, HI and repeats when HI changed. ``mtimecmp[c]`` (reset all ones,
so no timer interrupt out of reset) and ``msip[c]`` exist per logical core; any core and the host
may write any of them. The timer interrupt is ``mtime >= mtimecmp[c]``, registered; it stays 1
until software raises ``mtimecmp`` or lowers ``mtime``.

Interrupt controller (``dl_event_plic``)
----------------------------------------

Sixty-four level-sensitive lines ``l = 0 .. 63``, eight priority levels (0 never interrupts, 7
is the highest), one *target* per logical core ``t = 0 .. N - 1``.

Gateways. Per line a pending flag and a claimed flag (in service):

* ``pending[l]`` is set in the cycle after a cycle with ``irq_i[l] = 1``, ``pending[l] = 0`` and
  ``claimed[l] = 0``. It stays set when the line falls (a level request, once taken, is
  delivered); it is cleared only by a claim.
* A claim of line ``l`` clears ``pending[l]`` and sets ``claimed[l]``. While ``claimed[l]`` is set
  the line cannot become pending again.
* A complete of line ``l`` by target ``t`` clears ``claimed[l]`` if ``claimed[l]`` is set and
  ``ENABLE[t][l]`` is set; otherwise it is ignored. A line still high is pending again in the
  cycle after the complete takes effect.

Search. Per target, *eligible* lines are those with ``pending``, ``ENABLE[t][l]`` and
``PRIORITY[l] != 0``. The target's *top* line is the eligible line of highest priority, the lower
line number among equal priorities; ``TOP[t]`` holds it with its priority and a valid flag (none
eligible: invalid). The search is a binary tree of 63 compare-select nodes (3-bit priority and
6-bit line number; the left, lower-numbered input wins a tie), cut into two register stages:
stage 1 masks the 64 lines and runs three levels (64 to 8 candidates) into a register; stage 2
runs the remaining three levels (8 to 1) and compares the winner's priority with
``THRESHOLD[t]`` into the ``TOP[t]`` and ``external`` registers. ``TOP[t]`` and
``irq_o[t].external`` in cycle ``n + 2`` reflect the gateway, enable and priority registers of
cycle ``n`` and the threshold of cycle ``n + 1``. ``external`` is ``TOP[t]`` valid and its
priority greater than ``THRESHOLD[t]``. Each target has its own tree (six at flow-offload,
three at board-mgmt).

Claim. A read of ``CLAIM`` of target ``t`` (own target through the alias page, or target ``t``'s
block of the page) executed in cycle ``e`` takes line ``l`` = ``TOP[t]`` (the registered search
result) and validates it against the registers of cycle ``e``: if ``TOP[t]`` is valid,
``pending[l]``, ``ENABLE[t][l]`` and ``PRIORITY[l] != 0``, the claim answers ``{1'b1, 25'b0,
l[5:0]}`` (bit 31 set) and ``pending[l]`` falls, ``claimed[l]`` rises at the end of ``e``;
otherwise it answers 0 and changes nothing. Because ``TOP`` lags the gateways by two cycles, a
claim may answer 0 or a line of lower priority than one that became pending in the last two
cycles; it never answers a line twice (only one request executes per cycle on this page, and a
claim validates against the current pending flag). The threshold does not apply to a claim. A
claim is an ordinary non-blocking read: the recovery unit's replay log answers its re-execution
after a rollback, so its side effect is never performed twice. A claim from the host for any
target is allowed.

After a claim the target's ``external`` output falls in ``e + 3`` at the latest if no other line
qualifies, so a handler that returns sooner may see a claim answer 0 (a spurious entry).

Complete. A write of ``CLAIM`` (the same offset) with byte 0 enabled and ``[5:0] = l`` completes
line ``l`` for that target.

Timing
------

Every output (``irq_o``, ``park_o``, both responses) comes from flops. Paths into the unit:
the crossbar's request enters the request registers only; ``withdraw_i`` and ``core_helper_i``
cross a few gates into the park state and the response-ready register; ``irq_i`` and the event
lines go into the gateway and buffer flops through one gate. Inside: the event page's execute
cycle decodes the registered request, evaluates the barrier compares (``N`` bits per barrier)
and writes one response register; the round-robin choice of the response over ``S`` requesters
drives the crossbar's response routing, which registers it. The interrupt controller's execute
cycle holds the claim validation: a ``N``-to-1 select of ``TOP`` and of the enable row, a 64-to-1
select of pending, enable and priority, and the one-hot clear of the claimed line, about twenty
gate levels. The search stages hold three compare-select levels each; the 64-bit timer compare is
alone in its cycle. ``make synth-dl_event`` (flow-offload, slow corner, before placement)
meets the 2.5 ns clock with +851.4 ps worst slack; the worst register-to-register path (+1,537.7
ps, 19 levels) runs from the event page's request register through the decode and the barrier
completion into the park state (*Implementation*, Results).

Assertions
----------

At the end of each module (Verilator ``--assert``): a response holds until taken; the event page
never executes a request whose requester already has a response waiting; at most one response
leaves per cycle and only from a ready register; ``park_o`` is 0 for requesters that are not core
slots and never 1 in a cycle where that requester's response is ready; a barrier's arrival set is
a subset of the core slots; an answered parked read clears its park state; the claimed line's
pending flag was set; ``pending`` and ``claimed`` are never both set; the round-robin grant is
one-hot; the decoded barrier, core, target and priority selects are one-hot or empty; a waiting
interrupt-controller request holds its payload; reserved event lines are never set in a core's
or the host's buffer; the interrupt outputs are known out of reset.

Registers
---------

Page ``PageEvent`` (0x3), core view 0x1020_3000, slave window 0x20_3000. ``N`` = cores, ``B`` =
barriers.

======================  ==================  ======  =========  =========================================
offset                  name                access  reset      fields
======================  ==================  ======  =========  =========================================
0x000                   EV_INFO             RO      build      [3:0] cores, [7:4] barriers,
                                                               [15:8] event lines (0x20)
0x004                   EV_TRIGGER          WO      0          [7:0] software event lines, [23:16]
                                                               logical cores whose buffers get them,
                                                               [24] the host's buffer gets them
0x010                   MTIME_LO            RW      0          ``mtime[31:0]``
0x014                   MTIME_HI            RW      0          ``mtime[63:32]``
0x020                   EV_HOST_MASK        RW      0          event mask of the host
0x024                   EV_HOST_BUFFER      RO      0          events received for the host
0x028                   EV_HOST_CLEAR       WO      0          write 1: clear those host buffer bits
0x100 + 0x10 b          BAR_MASK[b]         RW      0          [N-1:0] participants (logical cores),
                                                               b < B; other bits read 0
0x104 + 0x10 b          BAR_ARRIVED[b]      RO      0          [N-1:0] cores waiting at barrier b
0x108 + 0x10 b          BAR_WAIT[b]         RO,     0          blocking arrive and wait: 0 on
                                            blocks             release, 0xFFFF_FFFF retry
0x200 + 0x20 c + 0x00   EV_MASK[c]          RW      0          event mask of logical core c, c < N
0x200 + 0x20 c + 0x04   EV_BUFFER[c]        RO      0          events received and not consumed
0x200 + 0x20 c + 0x08   EV_CLEAR[c]         WO      0          write 1: clear those buffer bits
0x200 + 0x20 c + 0x0C   EV_WAIT[c]          RO,     0          buffer AND mask, consumed; blocks for
                                            blocks             core c itself; 0xFFFF_FFFF retry
0x200 + 0x20 c + 0x10   MSIP[c]             RW      0          [0] machine software interrupt of c
0x200 + 0x20 c + 0x14   MTIMECMP_LO[c]      RW      FFFF_FFFF  ``mtimecmp[c][31:0]``
0x200 + 0x20 c + 0x18   MTIMECMP_HI[c]      RW      FFFF_FFFF  ``mtimecmp[c][63:32]``
======================  ==================  ======  =========  =========================================

Every other offset answers err, also 0x01C in a core block and the blocks and barriers past ``N``
and ``B``.

Alias page, event window (core view 0x1020_F000 + 0x000 .. 0x3FF, cores only): offsets 0x000 ..
0x018 are the requesting core's own block (the layout of offsets 0x200 + 0x20 c + 0x00 .. 0x18
with ``c = src``): EV_MASK 0x000, EV_BUFFER 0x004, EV_CLEAR 0x008, EV_WAIT 0x00C, MSIP 0x010,
MTIMECMP_LO 0x014, MTIMECMP_HI 0x018; offsets 0x100 + 0x10 b .. 0x108 + 0x10 b are the barrier
registers as on the page. Every other offset of the window answers err.

Page ``PageIrqCtrl`` (0x4), core view 0x1020_4000, slave window 0x20_4000. ``T = N`` targets.

======================  ==================  ======  =========  =========================================
offset                  name                access  reset      fields
======================  ==================  ======  =========  =========================================
0x000                   IC_INFO             RO      build      [7:0] lines (0x40), [11:8] priority
                                                               levels (8), [15:12] targets
0x080                   IC_PENDING_LO       RO      0          pending flags of lines 0 .. 31
0x084                   IC_PENDING_HI       RO      0          lines 32 .. 63
0x088                   IC_CLAIMED_LO       RO      0          claimed (in service) lines 0 .. 31
0x08C                   IC_CLAIMED_HI       RO      0          lines 32 .. 63
0x100 + 4 l             IC_PRIORITY[l]      RW      0          [2:0] priority of line l, l < 64
0x200 + 0x20 t + 0x00   IC_ENABLE_LO[t]     RW      0          enables of lines 0 .. 31 for target t
0x200 + 0x20 t + 0x04   IC_ENABLE_HI[t]     RW      0          lines 32 .. 63
0x200 + 0x20 t + 0x08   IC_THRESHOLD[t]     RW      0          [2:0] interrupt when priority > this
0x200 + 0x20 t + 0x0C   IC_CLAIM[t]         RW      0          read: claim, [31] valid, [5:0] line
                                                               (0: none); write: complete [5:0]
0x200 + 0x20 t + 0x10   IC_TOP[t]           RO      0          presented line, no side effect: [31]
                                                               valid, [10:8] priority, [5:0] line
======================  ==================  ======  =========  =========================================

Every other offset answers err (also 0x014 .. 0x01C of a target block and the blocks past ``T``).
A write of IC_CLAIM with byte 0 disabled does nothing.

Alias page, interrupt window (core view 0x1020_F800 + 0x000 .. 0x3FF, cores only): offsets
0x000 .. 0x010 are the requesting core's own target block (IC_ENABLE_LO 0x000, IC_ENABLE_HI
0x004, IC_THRESHOLD 0x008, IC_CLAIM 0x00C, IC_TOP 0x010, target ``t = src``). Every other offset
of the window answers err.

Integration in the cluster
--------------------------

``u_event`` in ``dl_cluster`` (*Cluster top level*): targets ``PageEvent`` and ``PageIrqCtrl`` of
``dl_periph_xbar`` (with their alias flags); ``irq_o`` into ``event_irq``, which drives
``slot_in[s].irq``, so that the redundancy unit's fan-out gives every member of a group the main
slot's interrupts in the same cycle; ``park_o`` into ``event_park``, ORed with ``wq_park`` into
``reg_park``; ``withdraw_i`` from ``reg_withdraw`` (``rec_withdraw[s] || slot_out[s].wake`` for
core slots, 0 for the others); ``core_helper_i`` from ``dl_hmr``; ``irq_i`` from ``irq_sync``;
``irq_host_o`` into ``event_irq_host``, cluster control's source ``HostIrqEvent``. The slot
clock-gate enable is ``(!slot_out[s].sleep && !reg_park[s]) || slot_out[s].wake ||
slot_fetch_busy[s] || !rst_core_n``, where ``slot_fetch_busy[s]`` holds the clock while the
slot's fetch port has a request, a kill or an unanswered fetch (the front end of a stalled core
keeps fetching until its buffer is full, and a gated core would lose that acceptance or
response); the redundancy unit fans the main slot's enable out to the members. The helper
interrupt ``hmr_helper_irq``, the software-recovery interrupt ``rec_sw_irq``, the group events
``hmr_group_event``, ``dma_event`` and ``rec_withdraw`` come from units merged separately and
are tied to 0 in ``dl_cluster`` until then; the work queues' ``wq_event`` and ``wq_park`` are
wired.

Wake of a sleeping core. The core's ``wake`` output is its pending interrupts AND ``mie``
(``mstatus.MIE`` does not matter, as for WFI). A core in WFI wakes through the clock-gate enable.
A core parked at a barrier or in an event wait is woken by the same ``wake``: it withdraws the
parked read (retry value) and opens the gate, and the core takes the interrupt once the load has
completed (if ``mstatus.MIE`` allows). For the split-lock entry, software of every core that can
become a helper keeps ``mie[16]`` (``IrqPlatHelper``) set, so that the helper interrupt reaches it
in WFI, at a barrier or in an event wait. A core whose enabled interrupt is pending while
``mstatus.MIE`` is 0 gets the retry value from every blocking read at once, so it cannot arrive
at a barrier until it clears the source or its ``mie`` bit.

Deviations from the shared protocol
-----------------------------------

*Simultaneous barrier release.* The register bus gives a target one response port, so the
parked participants of a barrier are woken in the same cycle (``park_o`` falls together and
every clock gate opens together) but their responses leave one per cycle. The smallest change
that would answer them in the same cycle: a per-requester response vector from the event page
into ``dl_periph_xbar`` (beside its per-target response), which already has one response
register per requester.

Not built
---------

No prescaler for ``mtime``. No unit test bench: the unit is to be verified at the top level by
its own tests and its pages in the cluster model, written from this document; they have not
landed yet.

What has been run
-----------------

* ``make lint-dl_event_lint.0 lint-dl_event_lint.1 elab-dl_event_lint.0 elab-dl_event_lint.1``
  and the same for ``dl_cluster_lint``: clean.
* ``make synth-dl_event``: meets timing (*Implementation*, Results).
* Every top-level test of the other units passes with the unit wired at both presets
  (``top_regs`` and ``top_regs_bm`` stand as expected failures until the cluster model has
  pages 0x3 to 0x5, see the known-issues list); they check that the unit's reset state changes
  nothing for them (no interrupt, no park).
* Nothing in the repository yet exercises the unit's own functions. The designer ran a register
  sequence on the unit alone and a program on the cluster (every core parked at a barrier with
  its clock gated, a chain of event waits through the alias page, a read withdrawn by a timer
  interrupt) outside the repository; these are not make targets and are no verification.
* Since then the top-level tests ``top_event*`` verify the unit against its models (*Test
  plan*, Top level). ``top_sl_barrier_dma`` and ``_bm`` (*Test plan*, Rapid recovery and
  split-lock) run a split-lock entry while every core but the main one waits at barrier 0: each
  helper's parked wait is withdrawn by its helper interrupt (the slot's ``wake``) with the retry
  value and re-issued by its thread after the reload, the other cores' waits (flow-offload)
  stay parked through the group (the helpers leave the effective participant mask and no
  arrival completes it), and the barrier completes once the main core arrives after the exit;
  both runs pass these checks (the board-mgmt one stands as an expected failure on its
  mode-switch figures only).
