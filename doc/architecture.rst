Dunlin-CC architecture
======================

Dunlin-CC is a cluster of in-order dual-issue RV32IMAC_Zicsr_Zifencei_Zba_Zbb cores for SmartNIC
flow-offload and control firmware. The cores share a word-interleaved, QoS-arbitrated scratchpad,
a two-level instruction cache, hardware work queues and a descriptor DMA, and reach the host and
the NIC datapath through an AXI4 slave port and the system through an AXI4 master port, both on
their own clock. At run time the cores can be grouped into dual- or triple-core lockstep, with
the redundancy logic outside the core pipelines, and recover from a mismatch by a hardware
rollback. This document gives the cluster's structure; the unit boundaries are fixed in *Unit
interfaces*, each unit's internals in its microarchitecture document.

Block diagram
-------------

::

                 clk_fabric domain         |              clk_core domain
                                           |
   AXI4 slave  -->  dl_fabric_slv  ==async FIFOs==>  burst splitter --+--> 2 scratchpad lanes
   (64 b, 4 b ID)                          |                          +--> register path
                                           |
   APB4 debug  -->  CDC handshake =========|======>  dl_debug  --------> halt/resume, reg access,
                                           |                              bus master
                                           |
   AXI4 master <--  dl_fabric_mst <==async FIFOs==  arbiter + ID remap + QoS regulators
   (128/64 b, 6 b ID, AxQOS)               |          ^ L1 refills  ^ DMA  ^ uncached  ^ debug
                                           |
   irq_i[63:0] --> 2-flop synchronizers ---|------>  dl_event (barriers, events, timer, PLIC)
                                           |
                                           |    +-----------------------------------------+
                                           |    |  dl_hmr: grouping, fan-out, ID remap,   |
                                           |    |  voters (triple), checkers (pair),      |
                                           |    |  split-lock FSMs, fault log             |
                                           |    |  dl_recovery: SECDED backups, rollback, |
                                           |    |  replay log                             |
                                           |    +----+-------+-------+-------+------+-----+
                                           |         |       |       |       |      |
                                           |       core0   core1   core2   core3 .. core5
                                           |         |  (dl_core: IF AL ID EX MEM WB)
                                           |    core slot i: dl_l0 -- dl_data_router
                                           |                   |        |    |    |
                                           |                 dl_l1    dl_spm |  dl_periph_xbar
                                           |              (MSHRs)  (16 banks,|   |   |   |   |
                                           |                        QoS arb, |  ctrl wq dma ...
                                           |                        AMO,     |
                                           |                        LR/SC)   +--> fabric (uncached)
   fault_valid_o / fault_code_o, irq_host_o <-- registered, clk_core domain

Units
-----

=========================  ===============  ====================================================
unit                       instances        function
=========================  ===============  ====================================================
``dl_core``                one per core     six-stage dual-issue core, M/U, PMP, debug
``dl_hmr``                 one              grouping, input fan-out, voters and checkers,
                                            split-lock state machines, SP registers, fault log
``dl_recovery``            one per backup   SECDED backup of register file, PC and machine
                           set              CSRs; rollback controller; access replay log
``dl_l0``                  one per slot     private L0 instruction cache, next-line prefetch
``dl_l1``                  one              shared L1 instruction cache with merging MSHRs
``dl_data_router``         one per slot     steers data requests to scratchpad, registers,
                                            fabric
``dl_spm``                 one              crossbar, per-bank two-level QoS arbiter, bank
                                            controllers with read-modify-write and atomics
``dl_periph_xbar``         one              register-bus crossbar to the register targets
``dl_cluster_ctrl``        one              boot, fetch enable, classes, arbiter settings,
                                            host interrupt
``dl_event``               one              barriers, events, sleep/wake, timer, software
                                            interrupts, 64-line interrupt controller
``dl_wq``                  one              work-queue dispatcher
``dl_dma``                 one              descriptor-driven 1D/2D DMA channels
``dl_fabric``              one              master merge and regulators, slave splitter, the
                                            clock crossings of both AXI ports
``dl_debug``               one              External Debug Support 0.13 subset over APB4
common cells               many             FIFOs, asynchronous FIFO, synchronizers, reset
                                            synchronizer, clock gate, RAM wrappers, arbiters,
                                            SECDED codec, CDC handshake
=========================  ===============  ====================================================

Core *slot* i is the position of core i: its L0, its data router and its scratchpad, register and
fabric ports. In independent mode slot i carries core i; in a group the main core's slot carries
the group's single stream and the helpers' slots are idle.

Address map
-----------

Core view (32-bit):

=================================  ============  ============================================
range                              region        notes
=================================  ============  ============================================
0x1000_0000 .. + scratchpad size   scratchpad    128 KiB (flow-offload), 4 KiB (board-mgmt);
                                                 bank = word address mod number of banks
0x1020_0000 .. 0x102F_FFFF         peripherals   one 4 KiB page per register target; page 0xF
                                                 is the per-core alias page
0x8000_0000 .. 0xFFFF_FFFF         fabric        AXI address = {upper bits, addr[30:0]};
                                                 fetch cached, data uncached
everything else                    hole          access fault
=================================  ============  ============================================

Register pages above 0x1020_0000: 0 cluster control, 1 redundancy unit, 2 recovery, 3 event unit,
4 interrupt controller, 5 work queues, 6 DMA, 7 fabric regulators and counters, 8 scratchpad
counters, 0xF per-core alias (event unit at 0x000, work-queue pop at 0x400, interrupt claim at
0x800, each decoding to the requesting core's own registers).

The slave port sees a 16 MiB window: 0x00_0000 scratchpad, 0x20_0000 peripherals; the fabric
region is not reachable from it and holes return DECERR. Instructions are fetched from the fabric
region only. Cores leave reset held; the host sets each core's boot address (default
0x8000_0000) and fetch enable in cluster control.

Clocks and resets
-----------------

``clk_core`` (400 MHz) clocks everything except the port front-ends; ``clk_fabric`` (500 MHz)
clocks the AXI slave and master channel front-ends and the APB front-end. The two are
asynchronous: each AXI channel crosses through a gray-coded asynchronous FIFO, APB through a
request/acknowledge handshake, the interrupt lines through two-flop synchronizers. One
asynchronous active-low reset ``rst_ni`` enters a reset synchronizer per domain. ``test_mode_i``
bypasses the reset synchronizers and forces the clock gates on.

Commit, backup and rollback
---------------------------

Instructions commit in order at WB. Every cycle each core reports its commits on the state-backup
port; each backup set shadows one main core from the voted (triple) or checked (pair) copy, with
SECDED on every word. The redundancy unit compares every output of a group every cycle. On a
mismatch the recovery unit holds the group, drains the accesses already emitted (their responses
go into the replay log), checks every backup word, clears the cores, restores register file, CSRs
and PC in parallel, and releases them; re-executed accesses are answered from the replay log, so
no access with a side effect is performed twice. An uncorrectable backup word falls back to
software recovery (triple) or holds the group (pair).

Status of the units
-------------------

The status of every unit (built, tested, not yet built) is kept in *Known issues*.

Departures from the architectural decisions
-------------------------------------------

* Instruction memory hierarchy ("a refill is one AXI burst"): an L1 refill starts at the missed
  beat, so that the waiting fetch is served from the first beat (critical word first). The
  fabric master takes INCR bursts only from its sources (*Fabric master*: its burst rules and
  their assertion), so a refill that misses past beat 0 is two INCR bursts on one AXI ID, the
  missed beat to the end of the line, then beat 0 up to it; AXI's order per ID returns them in
  the order of a WRAP burst. One WRAP burst would need the fabric master's splitting and
  ordering rules to accept WRAP; that is not built (*Known issues*, Instruction cache).
