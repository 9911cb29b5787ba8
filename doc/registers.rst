Registers
=========

Every register target occupies one 4 KiB page above 0x1020_0000 in the core view (0x20_0000 in
the slave-port window). Registers are 32 bits wide, little-endian, and accept byte enables unless
noted. An offset without a register answers an error (access fault to a core, SLVERR to the slave
port); a write to a read-only register is ignored without an error; write-only registers read 0.
Reset values are given in hexadecimal.

=====  =====================  =======================================================
page   target                 register map
=====  =====================  =======================================================
0x0    cluster control        below
0x1    redundancy unit        *Redundancy unit*, section Registers
0x2    recovery               *Rapid recovery unit*, section Registers
0x3    event unit             *Event unit and interrupt controller*, section Registers
0x4    interrupt controller   *Event unit and interrupt controller*, section Registers
0x5    work queues            below; semantics in *Work-queue dispatcher*
0x6    DMA                    *DMA*, section Registers
0x7    fabric regulators      *Fabric master*, section Registers
0x8    scratchpad counters    *Interconnect*, section Registers
0xF    per-core alias         event unit 0x000, work-queue pop block 0x400, interrupt
                              claim 0x800, each the requesting core's own registers
                              (event and interrupt windows below)
=====  =====================  =======================================================

Cluster control (page 0x0)
--------------------------

Module ``dl_cluster_ctrl``. A write takes effect in the cycle after it is accepted.

======  ===============  ======  ===========  ==================================================
offset  name             access  reset        fields
======  ===============  ======  ===========  ==================================================
0x000   ID               RO      444C_4343    "DLCC"
0x004   VERSION          RO      0001_0000    [31:16] major, [15:0] minor
0x008   CONFIG0          RO      build        [3:0] cores, [7:4] L1 MSHRs, [11:8] L1 ways,
                                              [19:12] banks, [23:20] DMA channels,
                                              [27:24] queues, [31:28] QoS classes
0x00C   CONFIG1          RO      build        [7:0] master data bytes, [15:8] log2 L1 bytes,
                                              [23:16] log2 L0 bytes, [31:24] log2 bank words
0x010   FETCH_EN         RW      0            bit i: core i fetches from its boot address
0x014   L1_INVAL         WO      0            write bit 0 = 1: invalidate the L1 (one pulse)
0x018   FABRIC_UPPER     RW      0            [8:0] AXI master address bits 39:31 for word
                                              sources
0x01C   ARB_CTRL         RW      0000_4004    [7:0] urgent-grant limit, [15:8] aging threshold
                                              in cycles
0x020   CLASS_WEIGHT     RW      0101_0101    [8c+7:8c] weight of class c (class 0, urgent,
                                              is not weighted)
0x024   CORE_CLASS       RW      all 1        [2i+1:2i] QoS class of core slot i
0x028   AXQOS_MAP        RW      all 1        [2q+1:2q] class of a slave-port access with AxQOS q
0x030   IRQ_STATUS       RW1C    0            sticky host interrupt sources; write 1 clears.
                                              [0] redundancy unit, [1] recovery unit
                                              (their host interrupts); [2] work queues; [3]
                                              DMA (DMA document, Registers); [4] event unit
                                              (host event buffer AND mask); the other bits
                                              read 0 and cannot be set
0x034   IRQ_ENABLE       RW      0            [4:0] bit i enables IRQ_STATUS bit i; the other
                                              bits read 0. irq_host_o = OR of (status AND
                                              enable), registered
0x038   IRQ_SET          WO      0            write 1 to bits [4:0] sets those status bits
                                              (software test); the other bits are ignored
0x040   BOOT_ADDR[i]     RW      8000_0000    boot address of core i, i < cores, at 0x040 + 4i
======  ===============  ======  ===========  ==================================================

Event unit (page 0x3) and interrupt controller (page 0x4)
---------------------------------------------------------

Module ``dl_event``; the full description (timing, blocking reads, withdraw, claim validation) is
in *Event unit and interrupt controller*, section Registers. A request executes in the cycle
after it is accepted; writes take effect at the end of that cycle. ``N`` = cores, ``B`` =
barriers. Blocking registers answer 0xFFFF_FFFF (``RegRetryValue``) when a parked read is
withdrawn or when read without blocking and not satisfied.

Page 0x3, event unit:

======================  ==============  ==========  =========  =====================================
offset                  name            access      reset      fields
======================  ==============  ==========  =========  =====================================
0x000                   EV_INFO         RO          build      [3:0] cores, [7:4] barriers,
                                                               [15:8] event lines (0x20)
0x004                   EV_TRIGGER      WO          0          [7:0] software event lines, [23:16]
                                                               logical cores that receive them,
                                                               [24] the host's buffer receives them
0x010                   MTIME_LO        RW          0          mtime[31:0], counts every clk_core
                                                               cycle
0x014                   MTIME_HI        RW          0          mtime[63:32]
0x020                   EV_HOST_MASK    RW          0          event mask of the host; buffer AND
                                                               mask raises source 4 of IRQ_STATUS
0x024                   EV_HOST_BUFFER  RO          0          events received for the host
0x028                   EV_HOST_CLEAR   WO          0          write 1: clear host buffer bits
0x100 + 0x10 b          BAR_MASK[b]     RW          0          [N-1:0] participant logical cores
0x104 + 0x10 b          BAR_ARRIVED[b]  RO          0          [N-1:0] cores waiting at barrier b
0x108 + 0x10 b          BAR_WAIT[b]     RO, blocks  0          arrive and wait; 0 on release
0x200 + 0x20 c          EV_MASK[c]      RW          0          event mask of logical core c
0x204 + 0x20 c          EV_BUFFER[c]    RO          0          events received, not consumed
0x208 + 0x20 c          EV_CLEAR[c]     WO          0          write 1: clear buffer bits
0x20C + 0x20 c          EV_WAIT[c]      RO, blocks  0          buffer AND mask, consumed; blocks
                                                               only for core c itself
0x210 + 0x20 c          MSIP[c]         RW          0          [0] software interrupt of core c
0x214 + 0x20 c          MTIMECMP_LO[c]  RW          FFFF_FFFF  mtimecmp[c][31:0]
0x218 + 0x20 c          MTIMECMP_HI[c]  RW          FFFF_FFFF  mtimecmp[c][63:32]
======================  ==============  ==========  =========  =====================================

Page 0x4, interrupt controller (targets are logical cores, ``t < N``; lines ``l < 64``):

======================  ===============  ======  =====  ==========================================
offset                  name             access  reset  fields
======================  ===============  ======  =====  ==========================================
0x000                   IC_INFO          RO      build  [7:0] lines (0x40), [11:8] priority levels
                                                        (8), [15:12] targets
0x080                   IC_PENDING_LO    RO      0      pending lines 0 .. 31
0x084                   IC_PENDING_HI    RO      0      pending lines 32 .. 63
0x088                   IC_CLAIMED_LO    RO      0      claimed lines 0 .. 31
0x08C                   IC_CLAIMED_HI    RO      0      claimed lines 32 .. 63
0x100 + 4 l             IC_PRIORITY[l]   RW      0      [2:0] priority, 0 never interrupts
0x200 + 0x20 t          IC_ENABLE_LO[t]  RW      0      line enables 0 .. 31 of target t
0x204 + 0x20 t          IC_ENABLE_HI[t]  RW      0      line enables 32 .. 63
0x208 + 0x20 t          IC_THRESHOLD[t]  RW      0      [2:0] interrupt when priority > threshold
0x20C + 0x20 t          IC_CLAIM[t]      RW      0      read claims: [31] valid, [5:0] line, 0 if
                                                        none; write [5:0] completes that line
0x210 + 0x20 t          IC_TOP[t]        RO      0      [31] valid, [10:8] priority, [5:0] line
======================  ===============  ======  =====  ==========================================

Alias page windows (cores only, the requesting core's own registers): event window 0x000
(EV_MASK 0x000, EV_BUFFER 0x004, EV_CLEAR 0x008, EV_WAIT 0x00C, MSIP 0x010, MTIMECMP_LO 0x014,
MTIMECMP_HI 0x018; barriers at 0x100 + 0x10 b as on page 0x3); interrupt window 0x800
(IC_ENABLE_LO 0x800, IC_ENABLE_HI 0x804, IC_THRESHOLD 0x808, IC_CLAIM 0x80C, IC_TOP 0x810).
Other offsets of both windows answer err.

Work queues (page 0x5)
----------------------

Module ``dl_wq``. The push page of the slave port (offset 0x21_0000, not on the register bus)
takes descriptors: queue ``q`` at 0x21_0000 + 0x200 * q, one 64-bit beat with all strobes per
descriptor (*Unit interfaces*, *Work-queue push port*). Pop semantics, dispatch, watermarks and
latencies: *Work-queue dispatcher*. A write takes effect at the edge of its acceptance; ``q`` is
a queue index (< queues), ``c`` a core index (< cores).

=============  ===========  ======  ===========  ===============================================
offset         name         access  reset        fields
=============  ===========  ======  ===========  ===============================================
0x000          WQ_ID        RO      444C_5751    "DLWQ"
0x004          WQ_CONFIG    RO      build        [3:0] queues, [11:8] log2 depth, [15:12]
                                                 classes, [19:16] cores
0x008          WQ_OVERFLOW  RW1C    0            bit q: OVERFLOW of queue q; write 1 clears
0x00C          WQ_IRQ       RO      0            bit q: queue q drives the host interrupt
0x010          WQ_NONEMPTY  RO      0            bit q: queue q is not empty
0x014          WQ_WAITING   RO      0            [7:0] bit c: core c has a waiting pop; [15:8]
                                                 bit c: it is parked
0x100 + 0x20q  QCFG         RW      see below    [0] EN, [5:4] CLASS, [15:8] WEIGHT, [23:16]
                                                 AFFINITY (bit c: core c), [24] HIGH_IE, [25]
                                                 LOW_IE
0x104 + 0x20q  QMARK        RW      see right    [15:0] HIGH (reset QueueDepth), [31:16] LOW
                                                 (reset 0)
0x108 + 0x20q  QSTATUS      RW1C    0            [15:0] OCCUPANCY (RO), [16] OVERFLOW, [17]
                                                 HIGH, [18] LOW (sticky, write 1 clears), [19]
                                                 FULL (RO)
0x10C + 0x20q  QPUSHED      RO      0            descriptors stored
0x110 + 0x20q  QPOPPED      RO      0            descriptors popped
0x114 + 0x20q  QDROPPED     RO      0            pushes dropped (full or disabled)
0x118 + 0x20q  QCTRL        WO      0            [0] FLUSH, [1] clear the three counters
0x400 + 0x80c  POP          RO      -            blocking pop (side effect)
0x404 + 0x80c  TRYPOP       RO      -            try-pop (side effect if a descriptor)
0x408 + 0x80c  POP_HI       RO      0            high word of the last descriptor popped
0x40C + 0x80c  POP_STATUS   RO      0            [2:0] RESULT: 0 NONE, 1 DESC, 2 EMPTY, 3
                                                 RETRY, 4 ERROR; [10:8] QUEUE
0x420 + 0x80c  QPOP[q]      RO      -            at + 4q: blocking pop from queue q only
0x440 + 0x80c  QTRYPOP[q]   RO      -            at + 4q: try-pop from queue q only
=============  ===========  ======  ===========  ===============================================

QCFG resets to EN 0, CLASS 1, WEIGHT 1 and the AFFINITY bits of every core present:
``003F_0110`` at flow-offload, ``0007_0110`` at board-mgmt. Offsets of queues ``q >=`` queues
and of pop blocks ``c >=`` cores answer err, and so do QPOP and QTRYPOP of an absent queue
(a directed pop of a queue that does not exist when read by the block's own core: ERROR in
POP_STATUS).

Through the alias page (sub-window 0x400, core view 0x1020_F400) offsets 0x00 to 0x7F are the
requesting core's pop block. A pop read answered without a descriptor returns 0xFFFF_FFFF (the
empty or retry value); POP_STATUS tells them apart. Pop reads of another core's block, or from
the slave port or the debug module, answer 0xFFFF_FFFF without side effect.
