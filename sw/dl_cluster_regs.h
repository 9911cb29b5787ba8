/*
 * dl_cluster_regs.h: register map of the Dunlin-CC cluster as software sees it.
 *
 * Addresses are given in two views:
 *   - core view (DL_CORE_*): the 32-bit address map of the cluster's own cores;
 *   - slave-port view (DL_SLV_*): byte offsets inside the 16 MiB window of the AXI slave port,
 *     laid out as the core view minus 0x1000_0000. The host adds the address at which it maps
 *     that window.
 * Each register target occupies one 4 KiB page of the peripheral window. Registers are 32 bits
 * wide and little-endian. Only the targets that exist in the RTL today have a register map here:
 * cluster control (page 0x0), the redundancy unit (0x1), the recovery unit (0x2), the event unit
 * (0x3), the interrupt controller (0x4), the work queues (0x5), the DMA (0x6), the fabric
 * regulators and counters (0x7), the scratchpad counters (0x8) and the alias page (0xF).
 *
 * Sources: the project documents Registers, Redundancy unit (section Registers), Rapid recovery
 * unit (section Registers), Event unit and interrupt controller (section Registers), Fabric
 * master (section Registers) and Interconnect (section Registers). Field macros come in pairs:
 * <NAME>_SHIFT (bit position of the field's lowest bit) and <NAME>_MASK (the field's bits in
 * place). <NAME>_RESET is the documented reset value.
 *
 * The file can be included from C and from assembly (constants only, no types, under
 * __ASSEMBLER__).
 */
#ifndef DL_CLUSTER_REGS_H
#define DL_CLUSTER_REGS_H

#ifdef __ASSEMBLER__
#define DL_U32(x) x
#else
#include <stdint.h>
#define DL_U32(x) UINT32_C(x)
#endif

/* ------------------------------------------------------------------------------------------ */
/* Address map                                                                                */
/* ------------------------------------------------------------------------------------------ */

/* Core view. */
#define DL_CORE_SPM_BASE        DL_U32(0x10000000) /* scratchpad, size per configuration */
#define DL_CORE_PERIPH_BASE     DL_U32(0x10200000) /* register targets, one page each */
#define DL_CORE_PERIPH_END      DL_U32(0x102FFFFF) /* last byte of the peripheral window */
#define DL_CORE_FABRIC_BASE     DL_U32(0x80000000) /* AXI master port, up to 0xFFFF_FFFF */
#define DL_CORE_BOOT_ADDR_RESET DL_U32(0x80000000) /* default boot address */

/* Slave-port view: byte offsets inside the slave window. The fabric region is not reachable
 * from the slave port; holes answer DECERR. */
#define DL_SLV_WINDOW_BYTES     DL_U32(0x01000000)
#define DL_SLV_SPM_BASE         DL_U32(0x00000000)
#define DL_SLV_PERIPH_BASE      DL_U32(0x00200000)

/* Scratchpad size of the two shipped configurations. */
#define DL_SPM_BYTES_FLOW_OFFLOAD DL_U32(0x00020000) /* 16 banks x 2048 words */
#define DL_SPM_BYTES_BOARD_MGMT   DL_U32(0x00001000) /* 4 banks x 256 words */

/* Register pages. */
#define DL_PAGE_BYTES           DL_U32(0x1000)
#define DL_PAGE_CLUSTER_CTRL    DL_U32(0x0)
#define DL_PAGE_HMR             DL_U32(0x1) /* redundancy unit */
#define DL_PAGE_RECOVERY        DL_U32(0x2) /* rapid recovery unit */
#define DL_PAGE_EVENT           DL_U32(0x3) /* event unit */
#define DL_PAGE_IRQ_CTRL        DL_U32(0x4) /* interrupt controller */
#define DL_PAGE_WQ              DL_U32(0x5) /* work queues */
#define DL_PAGE_DMA             DL_U32(0x6) /* DMA channels */
#define DL_PAGE_FABRIC          DL_U32(0x7) /* fabric regulators and counters */
#define DL_PAGE_SPM             DL_U32(0x8) /* scratchpad counters */
#define DL_PAGE_CORE_ALIAS      DL_U32(0xF) /* cores only: the requester's own registers */

/* Base address of a page, from the peripheral window base of either view. */
#define DL_PAGE_ADDR(periph_base, page) ((periph_base) + (page) * DL_PAGE_BYTES)

/* Sub-windows of the per-core alias page. */
#define DL_ALIAS_EVENT_OFFSET   DL_U32(0x000)
#define DL_ALIAS_WQ_OFFSET      DL_U32(0x400)
#define DL_ALIAS_IRQ_OFFSET     DL_U32(0x800)

/* Page bases in the core view. */
#define DL_CORE_CTRL_BASE       DL_U32(0x10200000)
#define DL_CORE_HMR_BASE        DL_U32(0x10201000)
#define DL_CORE_RECOVERY_BASE   DL_U32(0x10202000)
#define DL_CORE_EVENT_BASE      DL_U32(0x10203000)
#define DL_CORE_IRQ_CTRL_BASE   DL_U32(0x10204000)
#define DL_CORE_FABRIC_REGS_BASE DL_U32(0x10207000)
#define DL_CORE_SPM_REGS_BASE   DL_U32(0x10208000)
#define DL_CORE_ALIAS_BASE      DL_U32(0x1020F000)

/* Page bases in the slave-port view. */
#define DL_SLV_CTRL_BASE        DL_U32(0x00200000)
#define DL_SLV_HMR_BASE         DL_U32(0x00201000)
#define DL_SLV_RECOVERY_BASE    DL_U32(0x00202000)
#define DL_SLV_EVENT_BASE       DL_U32(0x00203000)
#define DL_SLV_IRQ_CTRL_BASE    DL_U32(0x00204000)
#define DL_SLV_FABRIC_REGS_BASE DL_U32(0x00207000)
#define DL_SLV_SPM_REGS_BASE    DL_U32(0x00208000)

/* Architectural limits that size register fields. */
#define DL_MAX_CORES            8 /* width of core masks */
#define DL_MAX_CLASSES          4 /* QoS classes; class 0 is urgent */
#define DL_WQ_MAX_QUEUES        8 /* work queues (register map) */
#define DL_URGENT_CLASS         0

/* ------------------------------------------------------------------------------------------ */
/* Cluster control (page 0x0, dl_cluster_ctrl)                                                */
/* Offsets without a register answer an error; writes to read-only registers are ignored.    */
/* ------------------------------------------------------------------------------------------ */

#define DL_CTRL_ID                      DL_U32(0x000) /* RO */
#define DL_CTRL_ID_RESET                DL_U32(0x444C4343) /* "DLCC" */

#define DL_CTRL_VERSION                 DL_U32(0x004) /* RO */
#define DL_CTRL_VERSION_RESET           DL_U32(0x00010000)
#define DL_CTRL_VERSION_MAJOR_SHIFT     16
#define DL_CTRL_VERSION_MAJOR_MASK      DL_U32(0xFFFF0000)
#define DL_CTRL_VERSION_MINOR_SHIFT     0
#define DL_CTRL_VERSION_MINOR_MASK      DL_U32(0x0000FFFF)

#define DL_CTRL_CONFIG0                 DL_U32(0x008) /* RO, value set by the build */
#define DL_CTRL_CONFIG0_CORES_SHIFT     0
#define DL_CTRL_CONFIG0_CORES_MASK      DL_U32(0x0000000F)
#define DL_CTRL_CONFIG0_L1_MSHRS_SHIFT  4
#define DL_CTRL_CONFIG0_L1_MSHRS_MASK   DL_U32(0x000000F0)
#define DL_CTRL_CONFIG0_L1_WAYS_SHIFT   8
#define DL_CTRL_CONFIG0_L1_WAYS_MASK    DL_U32(0x00000F00)
#define DL_CTRL_CONFIG0_BANKS_SHIFT     12
#define DL_CTRL_CONFIG0_BANKS_MASK      DL_U32(0x000FF000)
#define DL_CTRL_CONFIG0_DMA_CH_SHIFT    20
#define DL_CTRL_CONFIG0_DMA_CH_MASK     DL_U32(0x00F00000)
#define DL_CTRL_CONFIG0_QUEUES_SHIFT    24
#define DL_CTRL_CONFIG0_QUEUES_MASK     DL_U32(0x0F000000)
#define DL_CTRL_CONFIG0_CLASSES_SHIFT   28
#define DL_CTRL_CONFIG0_CLASSES_MASK    DL_U32(0xF0000000)

#define DL_CTRL_CONFIG1                 DL_U32(0x00C) /* RO, value set by the build */
#define DL_CTRL_CONFIG1_MST_BYTES_SHIFT 0  /* master data bytes */
#define DL_CTRL_CONFIG1_MST_BYTES_MASK  DL_U32(0x000000FF)
#define DL_CTRL_CONFIG1_LOG2_L1_SHIFT   8  /* log2 of the L1 bytes */
#define DL_CTRL_CONFIG1_LOG2_L1_MASK    DL_U32(0x0000FF00)
#define DL_CTRL_CONFIG1_LOG2_L0_SHIFT   16 /* log2 of the L0 bytes */
#define DL_CTRL_CONFIG1_LOG2_L0_MASK    DL_U32(0x00FF0000)
#define DL_CTRL_CONFIG1_LOG2_BANK_WORDS_SHIFT 24 /* log2 of the words per bank */
#define DL_CTRL_CONFIG1_LOG2_BANK_WORDS_MASK  DL_U32(0xFF000000)

#define DL_CTRL_FETCH_EN                DL_U32(0x010) /* RW, bit i: core i fetches */
#define DL_CTRL_FETCH_EN_RESET          DL_U32(0x00000000)

#define DL_CTRL_L1_INVAL                DL_U32(0x014) /* WO, reads 0 */
#define DL_CTRL_L1_INVAL_GO_MASK        DL_U32(0x00000001) /* write 1: invalidate the L1 */

#define DL_CTRL_FABRIC_UPPER            DL_U32(0x018) /* RW */
#define DL_CTRL_FABRIC_UPPER_RESET      DL_U32(0x00000000)
#define DL_CTRL_FABRIC_UPPER_SHIFT      0 /* AXI master address bits 39:31 */
#define DL_CTRL_FABRIC_UPPER_MASK       DL_U32(0x000001FF)

#define DL_CTRL_ARB_CTRL                DL_U32(0x01C) /* RW */
#define DL_CTRL_ARB_CTRL_RESET          DL_U32(0x00004004)
#define DL_CTRL_ARB_CTRL_URGENT_LIMIT_SHIFT 0 /* urgent-grant limit */
#define DL_CTRL_ARB_CTRL_URGENT_LIMIT_MASK  DL_U32(0x000000FF)
#define DL_CTRL_ARB_CTRL_AGING_SHIFT    8 /* aging threshold in cycles, 0: off */
#define DL_CTRL_ARB_CTRL_AGING_MASK     DL_U32(0x0000FF00)

#define DL_CTRL_CLASS_WEIGHT            DL_U32(0x020) /* RW, 8 bits per class */
#define DL_CTRL_CLASS_WEIGHT_RESET      DL_U32(0x01010101)
#define DL_CTRL_CLASS_WEIGHT_SHIFT(c)   (8u * (c))
#define DL_CTRL_CLASS_WEIGHT_MASK(c)    (DL_U32(0xFF) << DL_CTRL_CLASS_WEIGHT_SHIFT(c))

#define DL_CTRL_CORE_CLASS              DL_U32(0x024) /* RW, 2 bits per core slot */
#define DL_CTRL_CORE_CLASS_SHIFT(i)     (2u * (i))
#define DL_CTRL_CORE_CLASS_MASK(i)      (DL_U32(0x3) << DL_CTRL_CORE_CLASS_SHIFT(i))
/* Reset: class 1 in the field of each of the n cores. */
#define DL_CTRL_CORE_CLASS_RESET(n)     (DL_U32(0x5555) & ((DL_U32(1) << (2u * (n))) - 1u))

#define DL_CTRL_AXQOS_MAP               DL_U32(0x028) /* RW, 2 bits per AxQOS value */
#define DL_CTRL_AXQOS_MAP_RESET         DL_U32(0x55555555)
#define DL_CTRL_AXQOS_MAP_SHIFT(q)      (2u * (q))
#define DL_CTRL_AXQOS_MAP_MASK(q)       (DL_U32(0x3) << DL_CTRL_AXQOS_MAP_SHIFT(q))

#define DL_CTRL_IRQ_STATUS              DL_U32(0x030) /* RW1C, sticky host interrupt sources */
#define DL_CTRL_IRQ_ENABLE              DL_U32(0x034) /* RW */
#define DL_CTRL_IRQ_SET                 DL_U32(0x038) /* WO, write 1 sets status bits */

#define DL_CTRL_BOOT_ADDR(i)            (DL_U32(0x040) + 4u * (i)) /* RW, i < cores */
#define DL_CTRL_BOOT_ADDR_RESET         DL_U32(0x80000000)

/* ------------------------------------------------------------------------------------------ */
/* Redundancy unit (page 0x1, dl_hmr)                                                         */
/* Offsets without a register answer an error; so do writes to read-only registers.          */
/* ------------------------------------------------------------------------------------------ */

#define DL_HMR_ID                       DL_U32(0x000) /* RO */
#define DL_HMR_ID_RESET                 DL_U32(0x444C484D) /* "DLHM" */

#define DL_HMR_CONFIG                   DL_U32(0x004) /* RO, value set by the build */
#define DL_HMR_CONFIG_CORES_SHIFT       0
#define DL_HMR_CONFIG_CORES_MASK        DL_U32(0x0000000F)
#define DL_HMR_CONFIG_PAIRS_SHIFT       4
#define DL_HMR_CONFIG_PAIRS_MASK        DL_U32(0x000000F0)
#define DL_HMR_CONFIG_TRIPLES_SHIFT     8
#define DL_HMR_CONFIG_TRIPLES_MASK      DL_U32(0x00000F00)
#define DL_HMR_CONFIG_LOG_DEPTH_SHIFT   16
#define DL_HMR_CONFIG_LOG_DEPTH_MASK    DL_U32(0x001F0000)

#define DL_HMR_GROUP_STATUS             DL_U32(0x008) /* RO */
#define DL_HMR_GROUP_STATUS_RESET       DL_U32(0x00000000)
#define DL_HMR_GROUP_STATUS_GROUPED_SHIFT 0 /* cores in a group */
#define DL_HMR_GROUP_STATUS_GROUPED_MASK  DL_U32(0x000000FF)
#define DL_HMR_GROUP_STATUS_HELPER_SHIFT  8 /* helper cores */
#define DL_HMR_GROUP_STATUS_HELPER_MASK   DL_U32(0x0000FF00)
#define DL_HMR_GROUP_STATUS_HELD_SHIFT    16 /* held cores */
#define DL_HMR_GROUP_STATUS_HELD_MASK     DL_U32(0x00FF0000)

/* Mode registers: PAIR_MODE[k], k < cores / 2, and TRIPLE_MODE[k], k < cores / 3. A write with
 * byte 0 enabled is a mode request with EN = bit 0; the other fields are read-only. Before the
 * group's cores start (FETCH_EN) a request takes effect at once. Once they have started, EN = 1
 * from the main core k itself starts the split-lock entry (SL_STATE ENTRY, helper interrupts,
 * lock, SL_STATE SYNC, then ACTIVE) and from any other requester is rejected; EN = 0 exits
 * (helpers cleared; the main core goes on), aborts a pending entry (ABORTED) or, for a held
 * group, clears every member. */
#define DL_HMR_PAIR_MODE(k)             (DL_U32(0x010) + 4u * (k)) /* RW */
#define DL_HMR_TRIPLE_MODE(k)           (DL_U32(0x020) + 4u * (k)) /* RW */
#define DL_HMR_MODE_RESET               DL_U32(0x00000000)
#define DL_HMR_MODE_EN_SHIFT            0
#define DL_HMR_MODE_EN_MASK             DL_U32(0x00000001)
#define DL_HMR_MODE_ACTIVE_SHIFT        1 /* RO: the group is active now */
#define DL_HMR_MODE_ACTIVE_MASK         DL_U32(0x00000002)
#define DL_HMR_MODE_SL_STATE_SHIFT      4 /* RO: split-lock state, DL_HMR_SL_* */
#define DL_HMR_MODE_SL_STATE_MASK       DL_U32(0x00000030)
#define DL_HMR_SL_IDLE                  0
#define DL_HMR_SL_ENTRY                 1 /* entry pending: helpers save and meet */
#define DL_HMR_SL_SYNC                  2 /* locked: the main core's state goes to every member */
#define DL_HMR_SL_EXIT                  3 /* exit pending until a sequence ends */
#define DL_HMR_MODE_REJECTED_SHIFT      8 /* RO: the last request was rejected */
#define DL_HMR_MODE_REJECTED_MASK       DL_U32(0x00000100)
#define DL_HMR_MODE_ABORTED_SHIFT       9 /* RO: the last entry was aborted */
#define DL_HMR_MODE_ABORTED_MASK        DL_U32(0x00000200)
#define DL_HMR_PAIR_MODE_HELD_SHIFT     16 /* RO: the pair is held after a mismatch */
#define DL_HMR_PAIR_MODE_HELD_MASK      DL_U32(0x00010000)
#define DL_HMR_TRIPLE_MODE_OUTVOTED_SHIFT 16 /* RO: bit m = member m flagged */
#define DL_HMR_TRIPLE_MODE_OUTVOTED_MASK  DL_U32(0x00070000)
#define DL_HMR_TRIPLE_MODE_HELD_SHIFT   24 /* RO: the triple is held after two members differed */
#define DL_HMR_TRIPLE_MODE_HELD_MASK    DL_U32(0x01000000)

#define DL_HMR_FAULT_STATUS             DL_U32(0x040) /* RW1C (OVERFLOW only) */
#define DL_HMR_FAULT_STATUS_NOT_EMPTY_SHIFT 0 /* RO */
#define DL_HMR_FAULT_STATUS_NOT_EMPTY_MASK  DL_U32(0x00000001)
#define DL_HMR_FAULT_STATUS_OVERFLOW_SHIFT  1 /* write 1 clears */
#define DL_HMR_FAULT_STATUS_OVERFLOW_MASK   DL_U32(0x00000002)
#define DL_HMR_FAULT_STATUS_COUNT_SHIFT     8 /* RO: entries in the log */
#define DL_HMR_FAULT_STATUS_COUNT_MASK      DL_U32(0x00001F00)

#define DL_HMR_FAULT_HEAD               DL_U32(0x044) /* RO: oldest entry, reading never pops */
#define DL_HMR_FAULT_HEAD_CODE_SHIFT    0 /* enum dl_fault_code values below */
#define DL_HMR_FAULT_HEAD_CODE_MASK     DL_U32(0x0000000F)
#define DL_HMR_FAULT_HEAD_CORE_SHIFT    8
#define DL_HMR_FAULT_HEAD_CORE_MASK     DL_U32(0x00000700)
#define DL_HMR_FAULT_HEAD_GROUP_SHIFT   16 /* group slot */
#define DL_HMR_FAULT_HEAD_GROUP_MASK    DL_U32(0x00070000)
#define DL_HMR_FAULT_HEAD_MULTI_SHIFT   24 /* more than one core flagged */
#define DL_HMR_FAULT_HEAD_MULTI_MASK    DL_U32(0x01000000)
#define DL_HMR_FAULT_HEAD_MEMBERS_SHIFT 25 /* triple events: bit m = member m flagged */
#define DL_HMR_FAULT_HEAD_MEMBERS_MASK  DL_U32(0x0E000000)
#define DL_HMR_FAULT_HEAD_VALID_SHIFT   31
#define DL_HMR_FAULT_HEAD_VALID_MASK    DL_U32(0x80000000)

#define DL_HMR_FAULT_STAMP              DL_U32(0x048) /* RO: cycle stamp of the oldest entry */

#define DL_HMR_FAULT_POP                DL_U32(0x04C) /* WO, reads 0 */
#define DL_HMR_FAULT_POP_GO_MASK        DL_U32(0x00000001) /* write 1: remove the oldest entry */

#define DL_HMR_FAULT_OUT                DL_U32(0x050) /* RW1C: bit g, fault output of slot g */
#define DL_HMR_FAULT_CODE               DL_U32(0x054) /* RO: 4 bits per group slot */
#define DL_HMR_FAULT_CODE_SHIFT(g)      (4u * (g))
#define DL_HMR_FAULT_CODE_MASK(g)       (DL_U32(0xF) << DL_HMR_FAULT_CODE_SHIFT(g))

#define DL_HMR_IRQ_ENABLE               DL_U32(0x058) /* RW */
#define DL_HMR_IRQ_ENABLE_FAULT_MASK    DL_U32(0x00000001) /* while a fault output is set */
#define DL_HMR_IRQ_ENABLE_LOG_MASK      DL_U32(0x00000002) /* while the log is not empty */

#define DL_HMR_SPLIT_STATUS             DL_U32(0x060) /* RO */
#define DL_HMR_SPLIT_STATUS_SAVED_SHIFT      0 /* helpers saved for a pending entry */
#define DL_HMR_SPLIT_STATUS_SAVED_MASK       DL_U32(0x000000FF)
#define DL_HMR_SPLIT_STATUS_HELPER_IRQ_SHIFT 8 /* helper interrupts up */
#define DL_HMR_SPLIT_STATUS_HELPER_IRQ_MASK  DL_U32(0x0000FF00)
#define DL_HMR_SPLIT_STATUS_RETURNING_SHIFT  16 /* cores to be cleared once they sleep */
#define DL_HMR_SPLIT_STATUS_RETURNING_MASK   DL_U32(0x00FF0000)

/* Per-ID stack-pointer registers SP[i], i < cores: a core writes the one of its hart ID. A
 * non-zero write by core i marks it saved (helper of a pending entry) or returning; boot code
 * finds a saved frame there. */
#define DL_HMR_SP_BASE                  DL_U32(0x080) /* SP[0]; usable from assembly */
#define DL_HMR_SP(i)                    (DL_HMR_SP_BASE + 4u * (i)) /* RW */
#define DL_HMR_SP_RESET                 DL_U32(0x00000000)

/* The split-lock helper interrupt's mip and mie bit, also its mcause code (with bit 31). */
#define DL_IRQ_PLAT_HELPER              DL_IRQ_PLAT_HELPER_BIT

/* Fault codes (FAULT_HEAD.CODE, FAULT_CODE fields, the fault_code_o outputs). */
#define DL_FAULT_NONE            0
#define DL_FAULT_DUAL_MISMATCH   1 /* pair mismatch */
#define DL_FAULT_TRIPLE_OUTVOTE  2 /* one core of a triple outvoted */
#define DL_FAULT_BACKUP_CORR     3 /* correctable backup word */
#define DL_FAULT_BACKUP_UNCORR   4 /* uncorrectable backup word */
#define DL_FAULT_REPLAY          5 /* re-executed access did not match its replay-log entry */
#define DL_FAULT_RECOVERY_AGAIN  6 /* second mismatch during recovery */
#define DL_FAULT_MODE_REJECT     7 /* overlapping groups requested */

/* ------------------------------------------------------------------------------------------ */
/* Rapid recovery unit (page 0x2, dl_recovery_regs)                                           */
/* Offsets without a register, and arrays of absent group slots, answer an error; writes to   */
/* read-only registers are ignored. Group slot g < cores / 2 (the main core g).               */
/* ------------------------------------------------------------------------------------------ */

#define DL_REC_ID                       DL_U32(0x000) /* RO */
#define DL_REC_ID_RESET                 DL_U32(0x444C5252) /* "DLRR" */

#define DL_REC_CONFIG                   DL_U32(0x004) /* RO, value set by the build */
#define DL_REC_CONFIG_GROUP_SLOTS_SHIFT 0
#define DL_REC_CONFIG_GROUP_SLOTS_MASK  DL_U32(0x0000000F)
#define DL_REC_CONFIG_REPLAY_SHIFT      4  /* replay-log entries */
#define DL_REC_CONFIG_REPLAY_MASK       DL_U32(0x000000F0)
#define DL_REC_CONFIG_WORDS_SHIFT       8  /* backup words per set */
#define DL_REC_CONFIG_WORDS_MASK        DL_U32(0x0000FF00)
#define DL_REC_CONFIG_LANES_SHIFT       16 /* check lanes */
#define DL_REC_CONFIG_LANES_MASK        DL_U32(0x001F0000)
#define DL_REC_CONFIG_BEATS_SHIFT       24 /* check beats */
#define DL_REC_CONFIG_BEATS_MASK        DL_U32(0x0F000000)

#define DL_REC_POLICY                   DL_U32(0x008) /* RW */
#define DL_REC_POLICY_RESET             DL_U32(0x00000000)
#define DL_REC_POLICY_DEFER_TRIPLE_MASK DL_U32(0x00000001) /* no re-sync on one outvoted core */

#define DL_REC_IRQ_ENABLE               DL_U32(0x00C) /* RW */
#define DL_REC_IRQ_ENABLE_RESET         DL_U32(0x00000000)
#define DL_REC_IRQ_ENABLE_UNCORR_MASK   DL_U32(0x00000001) /* while a STATUS.UNCORR bit is set */
#define DL_REC_IRQ_ENABLE_DONE_MASK     DL_U32(0x00000002) /* while a STATUS.DONE bit is set */

#define DL_REC_GROUP_STATE(g)           (DL_U32(0x010) + 4u * (g)) /* RO */
#define DL_REC_GROUP_STATE_STATE_SHIFT  0
#define DL_REC_GROUP_STATE_STATE_MASK   DL_U32(0x00000007)
#define DL_REC_GROUP_STATE_REPLAYING_MASK DL_U32(0x00000010)
#define DL_REC_GROUP_STATE_ENTRIES_SHIFT 8
#define DL_REC_GROUP_STATE_ENTRIES_MASK DL_U32(0x00000F00)
#define DL_REC_GROUP_STATE_RESTARTS_SHIFT 12
#define DL_REC_GROUP_STATE_RESTARTS_MASK DL_U32(0x00003000)
#define DL_REC_GROUP_STATE_SW_RECOVERY_MASK DL_U32(0x00010000)

/* Sequence states (GROUP_STATE.STATE). */
#define DL_REC_STATE_IDLE               0
#define DL_REC_STATE_DRAIN              1
#define DL_REC_STATE_CLEAR              2
#define DL_REC_STATE_RESTORE            3
#define DL_REC_STATE_SW_WAIT            4 /* software recovery requested */
#define DL_REC_STATE_SW_RELOAD          5 /* members cleared, software reloads */
#define DL_REC_STATE_HELD               6 /* held until the group is split */

#define DL_REC_GROUP_CAUSE(g)           (DL_U32(0x020) + 4u * (g)) /* RO */
#define DL_REC_GROUP_CAUSE_CODE_SHIFT   0  /* DL_FAULT_* code, 0 for a lock or RESYNC */
#define DL_REC_GROUP_CAUSE_CODE_MASK    DL_U32(0x0000000F)
#define DL_REC_GROUP_CAUSE_LOCK_MASK    DL_U32(0x00000010)
#define DL_REC_GROUP_CAUSE_DONE_SHIFT   16 /* sequences completed, wraps */
#define DL_REC_GROUP_CAUSE_DONE_MASK    DL_U32(0xFFFF0000)

#define DL_REC_CORR_COUNT(g)            (DL_U32(0x030) + 4u * (g)) /* RW, any write clears */
#define DL_REC_UNCORR_COUNT(g)          (DL_U32(0x040) + 4u * (g)) /* RW, any write clears */
#define DL_REC_COUNT_MASK               DL_U32(0x0000FFFF) /* saturating */

#define DL_REC_RESYNC                   DL_U32(0x050) /* WO, bit g: re-synchronize triple g */

#define DL_REC_STATUS                   DL_U32(0x054) /* RW1C */
#define DL_REC_STATUS_DONE(g)           (DL_U32(1) << (g))
#define DL_REC_STATUS_UNCORR(g)         (DL_U32(1) << (8u + (g)))

/* ------------------------------------------------------------------------------------------ */
/* DMA (page 0x6, dl_dma_regs)                                                                */
/* Staging registers exist once per requester (each core slot, the slave port, the debug     */
/* module); a push copies the pusher's own set. Offsets without a register answer an error.   */
/* ------------------------------------------------------------------------------------------ */

#define DL_DMA_INFO                     DL_U32(0x000) /* RO, value set by the build */
#define DL_DMA_INFO_CHANNELS_SHIFT      0
#define DL_DMA_INFO_CHANNELS_MASK       DL_U32(0x0000000F)
#define DL_DMA_INFO_BURSTS_SHIFT        4 /* read capacity per channel, in 16-beat bursts */
#define DL_DMA_INFO_BURSTS_MASK         DL_U32(0x000000F0)
#define DL_DMA_INFO_PORTS_SHIFT         8 /* scratchpad word ports */
#define DL_DMA_INFO_PORTS_MASK          DL_U32(0x00000F00)
#define DL_DMA_INFO_DESC_DEPTH_SHIFT    12
#define DL_DMA_INFO_DESC_DEPTH_MASK     DL_U32(0x0000F000)
#define DL_DMA_INFO_DONE_DEPTH_SHIFT    16
#define DL_DMA_INFO_DONE_DEPTH_MASK     DL_U32(0x000F0000)
#define DL_DMA_INFO_BEAT_LOG2_SHIFT     20
#define DL_DMA_INFO_BEAT_LOG2_MASK      DL_U32(0x00F00000)

#define DL_DMA_SRC                      DL_U32(0x010) /* RW staging: source byte address */
#define DL_DMA_DST                      DL_U32(0x014) /* RW staging: destination byte address */
#define DL_DMA_ROW_BYTES                DL_U32(0x018) /* RW staging: [23:0] bytes per row */
#define DL_DMA_ROW_BYTES_MASK           DL_U32(0x00FFFFFF)
#define DL_DMA_ROWS                     DL_U32(0x01C) /* RW staging: [15:0] rows, 1 for 1D */
#define DL_DMA_ROWS_MASK                DL_U32(0x0000FFFF)
#define DL_DMA_SRC_STRIDE               DL_U32(0x020) /* RW staging: source row stride */
#define DL_DMA_DST_STRIDE               DL_U32(0x024) /* RW staging: destination row stride */

#define DL_DMA_CH_CTRL(ch)              (DL_U32(0x100) + 0x20u * (ch)) /* RW */
#define DL_DMA_CH_CTRL_CLASS_SHIFT      0 /* QoS class of the channel's scratchpad words */
#define DL_DMA_CH_CTRL_CLASS_MASK       DL_U32(0x00000003)
#define DL_DMA_CH_CTRL_IRQ_DONE_MASK    DL_U32(0x00000100)
#define DL_DMA_CH_CTRL_IRQ_ERR_MASK     DL_U32(0x00000200)
#define DL_DMA_CH_CTRL_RESET            DL_U32(0x00000001)

#define DL_DMA_CH_PUSH(ch)              (DL_U32(0x104) + 0x20u * (ch)) /* WO: [15:0] tag */
#define DL_DMA_CH_PUSH_TAG_MASK         DL_U32(0x0000FFFF)

#define DL_DMA_CH_CMD(ch)               (DL_U32(0x108) + 0x20u * (ch)) /* WO, write 1 */
#define DL_DMA_CH_CMD_ABORT_MASK        DL_U32(0x00000001)
#define DL_DMA_CH_CMD_RESTART_MASK      DL_U32(0x00000002)
#define DL_DMA_CH_CMD_CLEAR_FLAGS_MASK  DL_U32(0x00000004)

#define DL_DMA_CH_STATUS(ch)            (DL_U32(0x10C) + 0x20u * (ch)) /* RO */
#define DL_DMA_CH_STATUS_ACTIVE_MASK    DL_U32(0x00000001)
#define DL_DMA_CH_STATUS_STOPPED_MASK   DL_U32(0x00000002)
#define DL_DMA_CH_STATUS_ABORTING_MASK  DL_U32(0x00000004)
#define DL_DMA_CH_STATUS_ERROR_MASK     DL_U32(0x00000008) /* sticky */
#define DL_DMA_CH_STATUS_REFUSED_MASK   DL_U32(0x00000010) /* sticky */
#define DL_DMA_CH_STATUS_QUEUED_SHIFT   8
#define DL_DMA_CH_STATUS_QUEUED_MASK    DL_U32(0x00000F00)
#define DL_DMA_CH_STATUS_DONE_SHIFT     12 /* completion entries waiting */
#define DL_DMA_CH_STATUS_DONE_MASK      DL_U32(0x0000F000)
#define DL_DMA_CH_STATUS_CREDITS_SHIFT  16 /* pushes that would be accepted now */
#define DL_DMA_CH_STATUS_CREDITS_MASK   DL_U32(0x000F0000)

#define DL_DMA_CH_DONE_HEAD(ch)         (DL_U32(0x110) + 0x20u * (ch)) /* RO, oldest entry */
#define DL_DMA_CH_DONE_STATUS_SHIFT     0
#define DL_DMA_CH_DONE_STATUS_MASK      DL_U32(0x00000007)
#define DL_DMA_CH_DONE_REGION_MASK      DL_U32(0x00000008) /* error from a row's address check */
#define DL_DMA_CH_DONE_TAG_SHIFT        16
#define DL_DMA_CH_DONE_TAG_MASK         DL_U32(0xFFFF0000)

#define DL_DMA_CH_DONE_POP(ch)          (DL_U32(0x114) + 0x20u * (ch)) /* WO: remove the oldest */

/* Completion status codes (CH_DONE_HEAD.STATUS). */
#define DL_DMA_STATUS_NONE              0 /* completion FIFO empty */
#define DL_DMA_STATUS_OK                1
#define DL_DMA_STATUS_READ_ERROR        2
#define DL_DMA_STATUS_WRITE_ERROR       3
#define DL_DMA_STATUS_ABORTED           4

/* ------------------------------------------------------------------------------------------ */
/* Fabric regulators and counters (page 0x7, dl_fabric_mst_regs)                              */
/* Offsets outside the map answer an error; writes to read-only registers are ignored.        */
/* Source index i: 0 L1 refill, 1 .. D DMA channels, D + 1 + k core slot k, D + 1 + cores the */
/* debug module (D = DMA channels).                                                           */
/* ------------------------------------------------------------------------------------------ */

#define DL_FAB_INFO                     DL_U32(0x000) /* RO, value set by the build */
#define DL_FAB_INFO_SOURCES_SHIFT       0
#define DL_FAB_INFO_SOURCES_MASK        DL_U32(0x0000001F)
#define DL_FAB_INFO_CLASSES_SHIFT       8
#define DL_FAB_INFO_CLASSES_MASK        DL_U32(0x00000700)
#define DL_FAB_INFO_MST_BYTES_SHIFT     16
#define DL_FAB_INFO_MST_BYTES_MASK      DL_U32(0x00FF0000)

#define DL_FAB_CTRL                     DL_U32(0x004) /* WO, reads 0 */
#define DL_FAB_CTRL_CLEAR_MASK          DL_U32(0x00000001) /* write 1: clear every counter */

#define DL_FAB_AGE_LIMIT                DL_U32(0x008) /* RW, cycles before aging, 0: off */
#define DL_FAB_AGE_LIMIT_RESET          DL_U32(0x00000040)
#define DL_FAB_AGE_LIMIT_MASK           DL_U32(0x0000FFFF)

#define DL_FAB_SRC_REFILL               0
#define DL_FAB_SRC_DMA(ch)              (1u + (ch))
#define DL_FAB_SRC_CORE(dma_channels, k)              (1u + (dma_channels) + (k))
#define DL_FAB_SRC_DEBUG(dma_channels, cores)         (1u + (dma_channels) + (cores))

#define DL_FAB_SRC_CTRL(i)              (DL_U32(0x100) + 0x10u * (i)) /* RW */
#define DL_FAB_SRC_CTRL_ENABLE_MASK     DL_U32(0x00000001) /* regulator enable */
#define DL_FAB_SRC_CTRL_QOS_IN_SHIFT    8 /* AxQOS in profile */
#define DL_FAB_SRC_CTRL_QOS_IN_MASK     DL_U32(0x00000F00)
#define DL_FAB_SRC_CTRL_QOS_OUT_SHIFT   12 /* AxQOS out of profile */
#define DL_FAB_SRC_CTRL_QOS_OUT_MASK    DL_U32(0x0000F000)
/* Reset: enable 0, QOS_OUT 0, QOS_IN 8 (refill, core slots) or 4 (DMA, debug module). */
#define DL_FAB_SRC_CTRL_RESET_REFILL_CORE DL_U32(0x00000800)
#define DL_FAB_SRC_CTRL_RESET_DMA_DEBUG   DL_U32(0x00000400)

#define DL_FAB_SRC_RATE(i)              (DL_U32(0x104) + 0x10u * (i)) /* RW */
#define DL_FAB_SRC_RATE_RESET           DL_U32(0x00000100) /* tokens per cycle, 1/256 beat */
#define DL_FAB_SRC_RATE_MASK            DL_U32(0x00000FFF)

#define DL_FAB_SRC_BUCKET(i)            (DL_U32(0x108) + 0x10u * (i)) /* RW, beats */
#define DL_FAB_SRC_BUCKET_RESET         DL_U32(0x00000010)
#define DL_FAB_SRC_BUCKET_MASK          DL_U32(0x000000FF)

#define DL_FAB_SRC_TOKENS(i)            (DL_U32(0x10C) + 0x10u * (i)) /* RO, 8 fraction bits */
#define DL_FAB_SRC_TOKENS_MASK          DL_U32(0x0000FFFF)

#define DL_FAB_CLS_GRANTS(c)            (DL_U32(0x200) + 0x10u * (c)) /* RO, wraps at 32 bits */
#define DL_FAB_CLS_STALLS(c)            (DL_U32(0x204) + 0x10u * (c)) /* RO, wraps at 32 bits */
#define DL_FAB_CLS_MAXWAIT(c)           (DL_U32(0x208) + 0x10u * (c)) /* RO, saturates */
#define DL_FAB_CLS_MAXWAIT_MASK         DL_U32(0x0000FFFF)

/* ------------------------------------------------------------------------------------------ */
/* Scratchpad counters (page 0x8, dl_spm_counters)                                            */
/* Offsets without a register answer an error; writes to read-only registers are ignored.    */
/* ------------------------------------------------------------------------------------------ */

#define DL_SPM_CTRL                     DL_U32(0x000) /* RW */
#define DL_SPM_CTRL_RESET               DL_U32(0x00000000)
#define DL_SPM_CTRL_CLEAR_MASK          DL_U32(0x00000001) /* write 1: clear, reads 0 */
#define DL_SPM_CTRL_FREEZE_MASK         DL_U32(0x00000002) /* 1: stop counting */

#define DL_SPM_INFO                     DL_U32(0x004) /* RO, value set by the build */
#define DL_SPM_INFO_PORTS_SHIFT         0
#define DL_SPM_INFO_PORTS_MASK          DL_U32(0x000000FF)
#define DL_SPM_INFO_BANKS_SHIFT         8
#define DL_SPM_INFO_BANKS_MASK          DL_U32(0x0000FF00)
#define DL_SPM_INFO_CLASSES_SHIFT       16
#define DL_SPM_INFO_CLASSES_MASK        DL_U32(0x00FF0000)

#define DL_SPM_GRANTS(c)                (DL_U32(0x010) + 8u * (c)) /* RO, saturates */
#define DL_SPM_WAITS(c)                 (DL_U32(0x014) + 8u * (c)) /* RO, saturates */

/* ------------------------------------------------------------------------------------------ */
/* Work queues (page 0x5, dl_wq); pushes through the slave port's push page                   */
/* Offsets without a register answer an error; writes to read-only registers are ignored.    */
/* ------------------------------------------------------------------------------------------ */

#define DL_SLV_WQ_PUSH_BASE             DL_U32(0x00210000) /* slave offset of the push page */
#define DL_WQ_PUSH_WINDOW               DL_U32(0x200)      /* bytes per queue, 64-bit beats */
#define DL_WQ_PUSH(q)                   (DL_SLV_WQ_PUSH_BASE + DL_WQ_PUSH_WINDOW * (q))
#define DL_CORE_WQ_ALIAS                DL_U32(0x1020F400) /* own pop block, core view */

#define DL_WQ_ID                        DL_U32(0x000) /* RO */
#define DL_WQ_ID_VALUE                  DL_U32(0x444C5751) /* "DLWQ" */
#define DL_WQ_CONFIG                    DL_U32(0x004) /* RO, value set by the build */
#define DL_WQ_CONFIG_QUEUES_SHIFT       0
#define DL_WQ_CONFIG_QUEUES_MASK        DL_U32(0x0000000F)
#define DL_WQ_CONFIG_LOG2_DEPTH_SHIFT   8
#define DL_WQ_CONFIG_LOG2_DEPTH_MASK    DL_U32(0x00000F00)
#define DL_WQ_CONFIG_CLASSES_SHIFT      12
#define DL_WQ_CONFIG_CLASSES_MASK       DL_U32(0x0000F000)
#define DL_WQ_CONFIG_CORES_SHIFT        16
#define DL_WQ_CONFIG_CORES_MASK         DL_U32(0x000F0000)
#define DL_WQ_OVERFLOW                  DL_U32(0x008) /* RW1C, bit q */
#define DL_WQ_IRQ                       DL_U32(0x00C) /* RO, bit q */
#define DL_WQ_NONEMPTY                  DL_U32(0x010) /* RO, bit q */
#define DL_WQ_WAITING                   DL_U32(0x014) /* RO, [7:0] waiting, [15:8] parked */

#define DL_WQ_QCFG(q)                   (DL_U32(0x100) + 0x20u * (q)) /* RW */
#define DL_WQ_QCFG_RESET                DL_U32(0x00FF0110) /* absent cores' bits read 0 */
#define DL_WQ_QCFG_EN_MASK              DL_U32(0x00000001)
#define DL_WQ_QCFG_CLASS_SHIFT          4
#define DL_WQ_QCFG_CLASS_MASK           DL_U32(0x00000030)
#define DL_WQ_QCFG_WEIGHT_SHIFT         8
#define DL_WQ_QCFG_WEIGHT_MASK          DL_U32(0x0000FF00)
#define DL_WQ_QCFG_AFFINITY_SHIFT       16
#define DL_WQ_QCFG_AFFINITY_MASK        DL_U32(0x00FF0000)
#define DL_WQ_QCFG_HIGH_IE_MASK         DL_U32(0x01000000)
#define DL_WQ_QCFG_LOW_IE_MASK          DL_U32(0x02000000)
#define DL_WQ_QMARK(q)                  (DL_U32(0x104) + 0x20u * (q)) /* RW */
#define DL_WQ_QMARK_HIGH_SHIFT          0
#define DL_WQ_QMARK_HIGH_MASK           DL_U32(0x0000FFFF) /* reset: queue depth */
#define DL_WQ_QMARK_LOW_SHIFT           16
#define DL_WQ_QMARK_LOW_MASK            DL_U32(0xFFFF0000) /* reset: 0 */
#define DL_WQ_QSTATUS(q)                (DL_U32(0x108) + 0x20u * (q)) /* RW1C flags */
#define DL_WQ_QSTATUS_OCC_SHIFT         0
#define DL_WQ_QSTATUS_OCC_MASK          DL_U32(0x0000FFFF)
#define DL_WQ_QSTATUS_OVERFLOW_MASK     DL_U32(0x00010000)
#define DL_WQ_QSTATUS_HIGH_MASK         DL_U32(0x00020000)
#define DL_WQ_QSTATUS_LOW_MASK          DL_U32(0x00040000)
#define DL_WQ_QSTATUS_FULL_MASK         DL_U32(0x00080000)
#define DL_WQ_QPUSHED(q)                (DL_U32(0x10C) + 0x20u * (q)) /* RO, wraps */
#define DL_WQ_QPOPPED(q)                (DL_U32(0x110) + 0x20u * (q)) /* RO, wraps */
#define DL_WQ_QDROPPED(q)               (DL_U32(0x114) + 0x20u * (q)) /* RO, wraps */
#define DL_WQ_QCTRL(q)                  (DL_U32(0x118) + 0x20u * (q)) /* WO */
#define DL_WQ_QCTRL_FLUSH_MASK          DL_U32(0x00000001)
#define DL_WQ_QCTRL_CLEAR_MASK          DL_U32(0x00000002)

/* Pop block of core c: page offset DL_WQ_POP_BLOCK(c), or DL_CORE_WQ_ALIAS for the own core. */
#define DL_WQ_POP_BLOCK(c)              (DL_U32(0x400) + 0x80u * (c))
#define DL_WQ_POP                       DL_U32(0x00) /* RO, blocking pop: low word */
#define DL_WQ_TRYPOP                    DL_U32(0x04) /* RO, try-pop: low word */
#define DL_WQ_POP_HI                    DL_U32(0x08) /* RO, high word of the last descriptor */
#define DL_WQ_POP_STATUS                DL_U32(0x0C) /* RO */
#define DL_WQ_POP_STATUS_RESULT_SHIFT   0
#define DL_WQ_POP_STATUS_RESULT_MASK    DL_U32(0x00000007)
#define DL_WQ_POP_STATUS_QUEUE_SHIFT    8
#define DL_WQ_POP_STATUS_QUEUE_MASK     DL_U32(0x00000700)
#define DL_WQ_POP_RESULT_NONE           DL_U32(0)
#define DL_WQ_POP_RESULT_DESC           DL_U32(1)
#define DL_WQ_POP_RESULT_EMPTY          DL_U32(2)
#define DL_WQ_POP_RESULT_RETRY          DL_U32(3)
#define DL_WQ_POP_RESULT_ERROR          DL_U32(4)
#define DL_WQ_QPOP(q)                   (DL_U32(0x20) + 4u * (q)) /* RO, blocking, queue q */
#define DL_WQ_QTRYPOP(q)                (DL_U32(0x40) + 4u * (q)) /* RO, try-pop, queue q */
#define DL_WQ_EMPTY_VALUE               DL_U32(0xFFFFFFFF) /* then read POP_STATUS */

/* ------------------------------------------------------------------------------------------ */
/* Event unit (page 0x3, dl_event_page)                                                       */
/* Offsets without a register answer an error; writes to read-only registers are ignored.    */
/* BAR_WAIT and EV_WAIT block a core that reads them (its own EV_WAIT) until released; they  */
/* answer DL_EV_RETRY when the wait is withdrawn (an enabled interrupt is pending) or when    */
/* read without blocking and not satisfied: software reads again.                            */
/* ------------------------------------------------------------------------------------------ */

#define DL_EV_RETRY                     DL_U32(0xFFFFFFFF)

#define DL_EV_INFO                      DL_U32(0x000) /* RO, value set by the build */
#define DL_EV_INFO_CORES_SHIFT          0
#define DL_EV_INFO_CORES_MASK           DL_U32(0x0000000F)
#define DL_EV_INFO_BARRIERS_SHIFT       4
#define DL_EV_INFO_BARRIERS_MASK        DL_U32(0x000000F0)
#define DL_EV_INFO_LINES_SHIFT          8
#define DL_EV_INFO_LINES_MASK           DL_U32(0x0000FF00)

#define DL_EV_TRIGGER                   DL_U32(0x004) /* WO, reads 0 */
#define DL_EV_TRIGGER_LINES_SHIFT       0 /* software event lines 0 .. 7 */
#define DL_EV_TRIGGER_LINES_MASK        DL_U32(0x000000FF)
#define DL_EV_TRIGGER_CORES_SHIFT       16 /* logical cores whose buffers receive them */
#define DL_EV_TRIGGER_CORES_MASK        DL_U32(0x00FF0000)
#define DL_EV_TRIGGER_HOST_MASK         DL_U32(0x01000000) /* the host's buffer receives them */

#define DL_EV_MTIME_LO                  DL_U32(0x010) /* RW, counts every clk_core cycle */
#define DL_EV_MTIME_HI                  DL_U32(0x014) /* RW */

#define DL_EV_HOST_MASK                 DL_U32(0x020) /* RW: buffer AND mask raises IRQ 4 */
#define DL_EV_HOST_BUFFER               DL_U32(0x024) /* RO */
#define DL_EV_HOST_CLEAR                DL_U32(0x028) /* WO, write 1 clears buffer bits */

#define DL_EV_BAR_MASK(b)               (DL_U32(0x100) + 0x10u * (b)) /* RW, participant cores */
#define DL_EV_BAR_ARRIVED(b)            (DL_U32(0x104) + 0x10u * (b)) /* RO */
#define DL_EV_BAR_WAIT(b)               (DL_U32(0x108) + 0x10u * (b)) /* RO, blocks: 0 */

#define DL_EV_CORE_BLOCK(c)             (DL_U32(0x200) + 0x20u * (c)) /* logical core c */
#define DL_EV_MASK_OFF                  DL_U32(0x00) /* RW */
#define DL_EV_BUFFER_OFF                DL_U32(0x04) /* RO */
#define DL_EV_CLEAR_OFF                 DL_U32(0x08) /* WO, write 1 clears buffer bits */
#define DL_EV_WAIT_OFF                  DL_U32(0x0C) /* RO, blocks: buffer AND mask, consumed */
#define DL_EV_MSIP_OFF                  DL_U32(0x10) /* RW, bit 0 */
#define DL_EV_MTIMECMP_LO_OFF           DL_U32(0x14) /* RW, reset FFFF_FFFF */
#define DL_EV_MTIMECMP_HI_OFF           DL_U32(0x18) /* RW, reset FFFF_FFFF */

/* Event lines (bit numbers of the buffers and masks). */
#define DL_EV_LINE_SOFTWARE(i)          (i)        /* i < 8 */
#define DL_EV_LINE_DMA(ch)              (8u + (ch)) /* descriptor ended */
#define DL_EV_LINE_WQ(q)                (12u + (q)) /* non-empty or high watermark */
#define DL_EV_LINE_GROUP(g)             (20u + (g)) /* mode change or recovery ended */

/* Platform interrupt bits of mip / mie. */
#define DL_IRQ_PLAT_HELPER_BIT          16 /* split-lock helper interrupt */
#define DL_IRQ_PLAT_RECOVERY_BIT        17 /* software re-synchronization */
#define DL_IRQ_PLAT_EVENT_BIT           18 /* own event buffer AND mask not zero */

/* ------------------------------------------------------------------------------------------ */
/* Interrupt controller (page 0x4, dl_event_plic)                                             */
/* ------------------------------------------------------------------------------------------ */

#define DL_IC_INFO                      DL_U32(0x000) /* RO, value set by the build */
#define DL_IC_INFO_LINES_SHIFT          0
#define DL_IC_INFO_LINES_MASK           DL_U32(0x000000FF)
#define DL_IC_INFO_PRIOS_SHIFT          8
#define DL_IC_INFO_PRIOS_MASK           DL_U32(0x00000F00)
#define DL_IC_INFO_TARGETS_SHIFT        12
#define DL_IC_INFO_TARGETS_MASK         DL_U32(0x0000F000)

#define DL_IC_PENDING_LO                DL_U32(0x080) /* RO */
#define DL_IC_PENDING_HI                DL_U32(0x084) /* RO */
#define DL_IC_CLAIMED_LO                DL_U32(0x088) /* RO */
#define DL_IC_CLAIMED_HI                DL_U32(0x08C) /* RO */
#define DL_IC_PRIORITY(l)               (DL_U32(0x100) + 4u * (l)) /* RW, [2:0], 0 never */

#define DL_IC_TARGET_BLOCK(t)           (DL_U32(0x200) + 0x20u * (t)) /* logical core t */
#define DL_IC_ENABLE_LO_OFF             DL_U32(0x00) /* RW, lines 0 .. 31 */
#define DL_IC_ENABLE_HI_OFF             DL_U32(0x04) /* RW, lines 32 .. 63 */
#define DL_IC_THRESHOLD_OFF             DL_U32(0x08) /* RW, [2:0] */
#define DL_IC_CLAIM_OFF                 DL_U32(0x0C) /* read claims, write [5:0] completes */
#define DL_IC_TOP_OFF                   DL_U32(0x10) /* RO, no side effect */
#define DL_IC_CLAIM_VALID_MASK          DL_U32(0x80000000)
#define DL_IC_CLAIM_LINE_MASK           DL_U32(0x0000003F)
#define DL_IC_TOP_PRIO_SHIFT            8
#define DL_IC_TOP_PRIO_MASK             DL_U32(0x00000700)

/* Alias page (cores only): the requesting core's own blocks, offsets from DL_CORE_ALIAS_BASE.
 * Event window: DL_ALIAS_EVENT_OFFSET + DL_EV_*_OFF, barriers at DL_EV_BAR_*(b) as on page 0x3;
 * interrupt window: DL_ALIAS_IRQ_OFFSET + DL_IC_*_OFF. */

/* ------------------------------------------------------------------------------------------ */
/* Field access                                                                               */
/* ------------------------------------------------------------------------------------------ */

/* Extract or place a field given its mask and shift. */
#define DL_FIELD_GET(value, mask, shift) (((value) & (mask)) >> (shift))
#define DL_FIELD_PUT(value, mask, shift) (((value) << (shift)) & (mask))

#endif /* DL_CLUSTER_REGS_H */
