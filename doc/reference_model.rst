Reference model
===============

The cluster's transaction-level reference model is a C++ library (``dv/model/``, namespace
``dl_model``) with a small DPI-C layer, compiled into the Verilator test benches. It is written
from the specification alone: the requirements (Scratchpad interconnect, Atomics, Performance
targets), the architecture (section 9, scratchpad interconnect and atomics), *Unit interfaces*,
*Interconnect*, *Registers*, *Redundancy unit*, *Fabric slave port*, *Fabric master* and *Cluster
top level*. It never reads the RTL. It has two parts: the cycle-level scratchpad model
(used by the scratchpad test bench) and the cluster model, a transaction-level view of the
cluster from the host on the AXI slave port (used by the top-level scoreboard). This document
says what the model covers today, how it is built and how a test uses it.

.. contents::
   :local:

Coverage
--------

================================================  ========  ====================================
part                                              state     source
================================================  ========  ====================================
bank array of all banks, word interleaving        done      *Interconnect*, "Addressing"
load, word store, sub-word store (RMW)            done      *Interconnect*, "Access types",
                                                            "Bank controller"
AMOs as RMW (AmoSwap .. AmoMaxu)                  done      *Interconnect*, "Bank controller";
                                                            RISC-V Unprivileged Specification,
                                                            "A" extension
LR/SC reservations (rules 1 to 6), resv_clear_i   done      *Interconnect*, "LR/SC reservations"
late cancel of the grant cycle                    done      *Interconnect*, "Cancel"
per-bank two-level arbiter, cycle accurate        done      *Interconnect*, "Per-bank arbiter":
                                                            urgent round robin, urgent-grant
                                                            limit, aging, weighted round robin
                                                            with credits and class pointer, RMW
                                                            busy cycle
per-port wait counters (aging)                    done      *Interconnect*, "Per-bank arbiter"
per-class grant and wait events                   done      *Interconnect*, "Counters"; the
                                                            register pipeline, CLEAR and FREEZE
                                                            are checked by the counter test's
                                                            own tally, not modelled
*cluster model*
slave-port burst decode, beats and lanes          done      *Fabric slave port*, "Burst decode",
                                                            "Beats and lanes": holes, absent
                                                            pages, alias page DECERR; FIXED,
                                                            WRAP, AxSIZE > 3 SLVERR
scratchpad image, byte by byte                    done      *Fabric slave port*, "Scratchpad
                                                            accesses"; core stores from Spike
cluster control registers                         done      *Registers*, "Cluster control"
redundancy unit registers and grouping rules      done      *Redundancy unit*, "Mode requests"
                                                            (every case of a requester that
                                                            is not a core: overlap and
                                                            started-group rejection, split,
                                                            split-lock exit), "Leaving the
                                                            held state", "Fault log",
                                                            "Registers"
fabric regulator settings and class counters      done      *Fabric master*, "Registers"
scratchpad counter page                           done      *Interconnect*, "Registers",
                                                            "Counters"
host interrupt (IRQ_STATUS sources, irq_host_o)   done      *Registers*; *Cluster top level*,
                                                            "Fault outputs and host interrupt"
lockstep faults, HELD, OUTVOTED, cycle stamps     not yet   not compared once a fault output
                                                            is set (*Cluster model*)
*unit models at their register ports*
event unit (page 0x3, alias window): timer,       done      the event-unit document:
software interrupts, barriers, event buffers                ``EventPage``, cycle accurate at
and waits, park and withdraw, host event buffer             the target port and the interrupt
and interrupt, platform interrupt bits                      outputs
interrupt controller (page 0x4, alias window):    done      same document: ``IrqCtrlPage``
gateways, priorities, enables, thresholds, the
two-stage search, claim and complete
work queues (page 0x5, alias window, push         done      the work-queue document:
port): push and drop, dispatch by class, WRR                ``WqPage``, one dispatch decision
and affinity, pop kinds, park and withdraw,                 per cycle as the document gives
pop registers, watermarks, events, overflow,                it; predicts every pop's
host interrupt                                              descriptor and every push's drop
*state machines stepped by the top-level bench*
rapid recovery sequence controller, one per       done      *Rapid recovery unit*, "Sequence
group slot: hold, quiesce of a triple's                     controller" ("When the hold
majority (a deferred access counts as                       starts", "Outvoted member",
outstanding), hold of an outvoted member alone,
drain and check, clear, restore beats,                      second mismatch, uncorrectable
release, restarts, held group, software                     word), "Cycle budget",
re-synchronization handshake, the recovery                  "Registers": ``RecoveryCtrl``,
page's counts                                               ``RecoveryPage``
split-lock state machines of the redundancy unit  not yet   the cluster model masks SP[i] and
                                                            SPLIT_STATUS once a core started
================================================  ========  ====================================

Classes
-------

One class per file, all in ``dl_model``:

=============================  ==============================================================
file                           content
=============================  ==============================================================
``spm_config.h``               ``SpmConfig``: ports, banks, words per bank, classes; word,
                               bank and effective-class helpers
``spm_access.h``               ``SpmAccess``: one port request (``dl_spm_req_t`` fields and
                               the cancel); ``Amo`` (the ``dl_amo_e`` encoding);
                               ``AccessKind``
``amo_alu.h/.cc``              ``AmoAlu``: new word of an AMO, merge of a sub-word store
``bank_array.h/.cc``           ``BankArray``: the words of every bank, each with a *known*
                               flag
``reservation_table.h/.cc``    ``ReservationTable``: one reservation per logical core
``spm_arbiter.h/.cc``          ``SpmArbiter``: one bank's arbiter, the document's algorithm
                               step by step; ``arbitrate()`` is one cycle
``spm_model.h/.cc``            ``SpmModel``: the scratchpad; ``step()`` is one cycle
``spm_dpi.cc``                 the DPI-C functions (``dl_spm_model_*``), one handle per model
``cluster_config.h``           ``ClusterConfig``: the configuration fields the cluster model
                               needs, derived counts (pairs, triples, fabric sources, ports),
                               the register pages with a target
``reg_prediction.h``           ``RegPrediction``: the expected read of one 32-bit register:
                               err, exact value of the masked bits, or bounds
``register_page.h/.cc``        ``RegisterPage``: one register target as a table (offset,
                               name, access RO/RW/WO/RW1C/W1S, reset, writable and defined
                               bits), byte enables, holes; hooks for side effects
``cluster_ctrl_page.h/.cc``    ``ClusterCtrlPage``: page 0x0
``hmr_groups.h/.cc``           ``HmrGroups``: pairs, triples, overlap and started-core
                               rejection, started cores, EN, REJECTED, HELD (pairs and
                               triples), OUTVOTED
``fault_log.h/.cc``            ``FaultLog``: capture registers, log FIFO, OVERFLOW
``hmr_page.h/.cc``             ``HmrPage``: page 0x1 over ``HmrGroups`` and ``FaultLog``
``fabric_page.h/.cc``          ``FabricPage``: page 0x7
``spm_counter_page.h/.cc``     ``SpmCounterPage``: page 0x8
``cluster_dma_page.h/.cc``     ``DmaPage``: page 0x6, registers only (no transfers): staging,
                               channel control, refused pushes, idle status
``spm_image.h/.cc``            ``SpmImage``: the scratchpad bytes with known flags
``cluster_model.h/.cc``        ``ClusterModel``: the slave port's decode and lanes over the
                               image and the pages; the host interrupt level
``cluster_dpi.cc``             the DPI-C functions (``dl_cluster_model_*``)
``unit_page.h/.cc``            ``UnitPage``: a register target stepped every core cycle at its
                               port (requests, responses, parked reads, withdraw)
``event_page.h/.cc``           ``EventPage``: page 0x3 and the alias event window
``irq_ctrl_page.h/.cc``        ``IrqCtrlPage``: page 0x4 and the alias interrupt window
``wq_page.h/.cc``              ``WqPage``: page 0x5, the alias pop window and the push port
``recovery_ctrl.h/.cc``        ``RecoveryCtrl``: the rapid recovery unit's sequence
                               controller of one group slot, stepped every core cycle with
                               what the test bench observed (mode, mismatch, no majority, the
                               members that differ from the vote, outstanding accesses,
                               backup-word upsets, RESYNC, lock, the software handshake)
``recovery_page.h/.cc``        ``RecoveryPage``: page 0x2 for the cluster model
``recovery_dpi.cc``            the DPI-C functions of the controller (``dl_recovery_model_*``),
                               called by the top-level recovery tracker
                               (``dv/top/top_recovery_track.svh``)
``unit_dpi.cc``                the DPI-C functions of the unit models (``dl_unit_*``,
                               ``dl_event_*``, ``dl_irq_*``, ``dl_wq_*``), called by the
                               top-level unit monitor every core cycle
=============================  ==============================================================

Cycle contract
--------------

A test calls, for every clock cycle *t* out of reset: ``set_request()`` for every port (valid,
address, ``we``, ``be``, ``wdata``, ``amo``, class, and the cancel of that cycle),
``set_resv_clear()``, ``configure()`` (class weights, urgent-grant limit, aging threshold; the
values of cycle *t*), then ``step()``. ``step()``

1. runs every bank's arbiter on the requests of cycle *t* (the cancel is not looked at), giving
   ``granted(p)``;
2. applies edge *t*: the write halves of the RMWs granted in *t - 1* and this cycle's word
   stores and successful SC writes are the write events of the edge; they clear matching
   reservations; then the SC clears and LR sets of cycle *t*; then ``resv_clear_i``, which beats
   everything. An SC decides on the reservations as they stand in cycle *t* with the same
   cycle's ``resv_clear_i`` applied (rules 2, 4 and 5);
3. records the RMW of cycle *t* for edge *t + 1* (its new word is computed from the word read at
   edge *t*);
4. updates the wait counters (``wait[p]``, saturating at 255) and the per-class events;
5. prepares ``response(p)`` for cycle *t + 1*: valid for every grant, ``rdata`` the old word (or
   the SC result 0/1), and ``checked``, false where the data are undefined.

A cancelled access is granted and answered as usual; it writes nothing, sets and clears no
reservation, and its response is not checked (its content is ignored by the requester).

Known words and reset
---------------------

The RAMs start with random contents and have no reset, so every word starts *unknown*. A
word-store, a successful SC or an AmoSwap makes it known; a sub-word store or another AMO of an
unknown word leaves it unknown; a load of an unknown word is answered with ``checked = false``.
``reset()`` resets the control state (arbiters, reservations, wait counters) and keeps the
memory; the write half of an RMW whose second cycle is cut by the reset may or may not happen
(the document does not say), so that word becomes unknown.

Choices where the documents leave room
--------------------------------------

* The arbiter configuration inputs take effect in the cycle they are driven (the document's
  algorithm reads them "in cycle *t*"), except the urgent-grant limit, which acts through each
  bank's registered level-2-due flag one cycle after it changes (*Interconnect*, Per-bank
  arbiter, step 3), and the aging threshold, whose aged flags follow it one cycle later.
* ``cancel_i`` outside a grant cycle has no effect.
* A class value ``>= NumClasses`` counts as ``NumClasses - 1`` everywhere, the per-class events
  included.
* LR from a port that is not a core slot is a plain load; SC from such a port fails, writes
  nothing and clears nothing.

Use from a SystemVerilog test bench
-----------------------------------

``dv/spm/spm_ref_model.svh`` wraps the DPI functions in a class. The scratchpad scoreboard
(``dv/spm/spm_scoreboard.svh``) is the reference use: each cycle, after the inputs have
settled and before the rising edge, it passes the sampled requests, cancels, reservation clears
and configuration to the model, calls ``step()``, compares the DUT's grants with
``granted(p)`` and keeps ``response(p)`` to compare with the DUT's responses in the next cycle;
in a reset cycle it calls ``reset()``. ``word()`` gives the model's memory image for the final
read-back, ``describe_bank()`` its arbiter state for trace messages.

Build: list the ``.cc`` files as Verilator sources and add ``-CFLAGS -I<repository>/dv/model``
(see ``dv/spm/unit.mk``). The model is plain C++17 with no dependency beyond ``svdpi.h``.

Cluster model
-------------

``ClusterModel`` predicts every host burst on the AXI slave port: its response (B, or R per
beat) and every read bit it can know. It works per burst, in the order the bursts complete,
and knows nothing of cycles: host accesses through the crossings are tens of cycles apart,
long enough for every register write to have taken effect and every registered output to have
settled before the next access.

Per burst: ``begin()`` decodes the window offset ``addr[23:0]`` once (scratchpad, a present
register page, or DECERR; then FIXED, WRAP, reserved or AxSIZE > 3 SLVERR); beat *i* has the
address rule of *Fabric slave port* (increment in the low 12 bits only) and a byte mask of the
64-bit bus (ANDed with WSTRB for writes); lane 0 is bytes 0..3, lane 1 bytes 4..7, a lane is
needed when its mask bits are not all zero. Scratchpad lanes read and write the byte image;
register lanes are one 32-bit access each, low lane first, with the lane's byte enables, on the
page's ``RegisterPage``. A register err makes the read beat or the write burst SLVERR; the data
of an erroring register beat are not compared; error bursts return zero data; a lane a
scratchpad beat does not need returns zeros; bytes of a needed lane outside the beat's mask
are compared with the stored word.

Register pages follow their documents' tables. Choices where the documents leave room:

* Only the bits of the documented fields are compared (FETCH_EN above the cores, CORE_CLASS
  above ``2 NumCores`` bits, reserved bits of SRC_CTRL and of the redundancy unit's registers
  are not). CLASS_WEIGHT and AXQOS_MAP are 32-bit fields at both presets.
* A write to a read-only register is ignored without err on every page (*Registers*).
* Host interrupt: five sources at both presets, IRQ_STATUS bits 0 .. 4 (*Registers*, cluster
  control: redundancy unit, recovery unit, work queues, DMA, event unit; *Cluster top level*,
  "Fault outputs and host interrupt"). Bits 31:5 of IRQ_STATUS and IRQ_ENABLE read 0 and no
  write sets them (IRQ_SET included); all 32 bits of both are compared. IRQ_STATUS is sticky and
  set again while a source is high; ``irq_host_o`` is OR(IRQ_STATUS AND IRQ_ENABLE). The
  redundancy unit's interrupt is (a fault output and its IRQ_ENABLE bit 0) or (the log not
  empty and bit 1).
* Fault log: one capture register per source (group slots, then the mode register); a
  captured entry enters the log FIFO (depth ``FaultLogDepth``, 8, the unit's default) before the
  next host access whenever there is room; a second event of a source whose capture register
  is occupied sets OVERFLOW. FAULT_HEAD is compared on VALID only when the log is empty.
  FAULT_STAMP is not compared.
* DMA page: the host's own staging set (the model sees no other requester); a CH_PUSH write
  with byte 0 enabled answers err and sets PUSH_REFUSED when the staging ROW_BYTES or ROWS is
  0, CH_CMD.CLEAR_FLAGS clears it; CH_STATUS is that of an idle channel (CREDITS 4). A push the
  model predicts accepted starts a transfer it does not follow: from then on that channel's
  CH_STATUS and CH_DONE_HEAD are not compared. INFO[7:4] (bursts in flight) is not compared,
  not being among the model's configuration fields.
* Counters the host cannot account for are bounds: the scratchpad GRANTS and WAITS are exact
  while the host's lanes are the only scratchpad traffic since the last reset (GRANTS: one per
  needed lane, class from AXQOS_MAP, not while FREEZE; WAITS 0: the two lanes of a beat address
  different banks and the slave port's two engines meet before the banks) and bounded below by
  the model's count and the last value read after a core has been enabled or host bursts
  overlapped; the fabric class counters are 0 until a core is enabled and then bounded below by
  the last value read since the last CTRL clear; SRC_TOKENS is bounded by the largest
  SRC_BUCKET programmed since reset (the document does not say whether a disabled regulator
  fills its bucket).
* Mode requests (*Redundancy unit*, Mode requests): the host is never the target's main core,
  so no split-lock entry starts from it. After every register write the model takes cluster
  control's FETCH_EN; a core whose fetch enable input after the fan-out (the FETCH_EN bit of
  its group's main core, or its own when independent) is 1 has started, until reset or a
  clear of the core (the split of a held group clears every member, the split-lock exit the
  helpers), after which its own FETCH_EN bit counts again. An enable of an inactive group is
  rejected (REJECTED, ``FaultModeReject``) when it overlaps an active group of the other kind
  (case 1) or a member has started (case 5) and forms the group otherwise (case 3); an enable
  of an active group changes nothing (case 2). A disable of an active group is always
  accepted: before startup it splits without a clear (case 8; case 9 if held); once started
  it is the split-lock exit (case 10: independent at once, helpers cleared, the main core goes
  on), the split of a held group (case 9) or an exit applied at the end of a running recovery
  sequence (case 7), which the model takes as applied by the next host access. A disable of an
  inactive group changes nothing (case 11). An accepted request clears REJECTED and OUTVOTED
  and keeps HELD, which only a split or ``release()`` (no caller yet) leaves; GROUP_STATUS's
  held-core field covers held pairs and held triples. Entries, aborts and pending exits that
  the cores' own mode writes start are not seen by the model (it sees host bursts only).
* Lockstep faults are outside the host's view: the model expects none, so HELD reads 0 and
  the clearing split never arises while faults are known. Once the test bench sees a fault
  output set (``set_faults_unknown()``), the fault log, FAULT_OUT, FAULT_CODE, the HELD,
  OUTVOTED and held-core fields and IRQ_STATUS bit 0 are no longer compared, and neither is
  ``irq_host_o``, until the next reset. From then on, the split of a started group whose main
  core's FETCH_EN bit is 0 has a started state the model cannot know (the split of a held
  group clears the main core, the exit does not): after such a request no mode register and
  no GROUP_STATUS is compared until the next reset.
* A reset returns every page to its reset state and keeps the scratchpad image; the bytes of a
  write burst cut by the reset are forgotten.

Core stores are not modelled cycle by cycle. The scoreboard forgets, when the first core is
enabled, every scratchpad byte that Spike's traces of the cores store and the shared AMO word
(the traces of the environment's monitors at that moment, without the helpers of the groups
formed then: a helper's monitor follows its main core's trace); when every core has ended it
writes Spike's final bytes into the image, and the shared word as the host left it plus each
of those cores' own total (the last value Spike's run of that core, alone and from a zeroed
word, stores there).

Use from the top-level test bench
---------------------------------

``dv/top/top_scoreboard.svh`` declares the DPI imports and the class ``top_scoreboard``, a
listener of the host's AXI master agent: for every completed burst it calls ``begin()``, then
``write_beat()`` per beat and ``write_resp()``, or ``read_beat()``, ``lane()`` and ``observe()``
per beat and lane, and compares; after every burst with no other burst open it compares
``irq_host_o`` with ``irq_host()``, and the environment's output checker compares it every
cycle outside the settling of a register write. Bursts that overlap a write in time are
applied, their read data are not compared and the scratchpad bytes of an overlapping write are
forgotten. It follows the cluster reset and the fault outputs. ``top_env`` creates it and
calls ``cores_done()`` before the end-of-run scratchpad check, which compares against the
model's image. The register tables are visible through
``dl_cluster_model_num_regs()`` and its siblings, so that ``top_test_regs`` walks every
register of every present page from the model's table. ``+reg_pages=<hex>`` overrides the
set of pages with a target (default 0x01C3: cluster control, redundancy unit, DMA, fabric,
scratchpad counters).

Build: the top-level test bench lists every ``dv/model/*.cc`` as a Verilator source with
``-CFLAGS -I<repository>/dv/model`` (``dv/top/unit.mk``), as the scratchpad test bench does.

Verification status of the cluster model
----------------------------------------

Run (both presets, fixed seeds, one at a time): ``make test_top_regs``, ``test_top_regs_bm``,
``test_top_smoke``, ``test_top_smoke_bm``, ``test_top_host``, ``test_top_host_bm``,
``test_top_reset`` and ``test_top_reset_bm``, every host burst compared with the model, all
passing; ``top_regs`` walks 108 registers at flow-offload and 68 at board-mgmt (four pages)
and compares 1,111 and 715 register lanes (54 and 38 us of simulated time, 8 and 3 s). The
same tests also passed on the top level without the redundancy unit (``+reg_pages=0181``).
The checks were seen to fail when the model was deliberately changed (a reset value, the
GROUP_STATUS helper field, the grant count, the scratchpad data written). ``test_spm_counters``
and ``test_spm_random`` still pass with the cluster model's files in the scratchpad test
bench.

After the started-core and held-state rules: ``make test_top_hmr_modes``,
``test_top_hmr_modes_bm``, ``test_top_regs``, ``test_top_regs_bm``, ``test_top_upset_triple``,
``test_top_upset_pair``, ``test_top_group_triples`` and ``test_sw_build`` pass, one at a time.
With the mode-request cases of the split-lock document (the host's split of a running group
is an exit): ``make test_top_hmr_modes`` and ``test_top_hmr_modes_bm`` pass; they accept a
rewrite of the running pair, reject an enable of another group with started cores and an
overlapping triple after FETCH_EN, accept the split of the running pair as an exit (helper's
L0 invalidated, reservation clears, no fault) and then reject its enable, compared with the
model before any fault output is set. Not exercised by any test: a clearing split or a
rewrite of a held group while the model still knows HELD (the model never sets HELD), the
unknown-outcome case after a fault, ``release()``, a host split during a running sequence
(case 7).

Not done: lockstep faults, cycle stamps and the host interrupt during the few cycles a
register write settles are not predicted (above); the counters are exact only while the host
is the only requester; reads of a core's scratchpad region while that core runs are not
compared; the order of overlapping host bursts is not modelled (their read data are not
compared); no covergroup records which registers and access kinds were reached.

Growing it
----------

Each further unit becomes its own classes (a work-queue dispatcher, a DMA channel, the mode and
recovery state machines) with the same per-cycle ``step()`` shape, and its own group of
``dl_*_model_*`` DPI functions in a file of its own. A cluster-level class can then own the unit
models and step them in order; the scratchpad model already takes its requests from whatever
drives its ports, so the DMA model can feed its DMA word ports.
