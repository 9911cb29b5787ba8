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
0x3    event unit             not yet built
0x4    interrupt controller   not yet built
0x5    work queues            not yet built
0x6    DMA                    not yet built
0x7    fabric regulators      *Fabric master*, section Registers
0x8    scratchpad counters    *Interconnect*, section Registers
0xF    per-core alias         event unit 0x000, work-queue pop 0x400, interrupt
                              claim 0x800, each the requesting core's own registers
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
                                              [0] redundancy unit, [1] recovery unit (their
                                              host interrupts); the other bits read 0 until
                                              the work queues and DMA exist
0x034   IRQ_ENABLE       RW      0            irq_host_o = OR of (status AND enable), registered
0x038   IRQ_SET          WO      0            write 1 sets status bits (software test)
0x040   BOOT_ADDR[i]     RW      8000_0000    boot address of core i, i < cores, at 0x040 + 4i
======  ===============  ======  ===========  ==================================================
