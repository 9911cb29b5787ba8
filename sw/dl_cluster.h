/*
 * dl_cluster.h: small driver of the Dunlin-CC cluster registers.
 *
 * The driver reaches the registers only through two functions that the caller supplies: a
 * 32-bit read and a 32-bit write of an address in one of the two views of dl_cluster_regs.h
 * (the core view, or an offset in the slave-port window). The caller's functions add whatever
 * mapping the platform needs, for example the host address of the slave window. write32 must
 * return only after the write has been answered (on the slave port: after its B response), so
 * that a later read sees its effect. Every register update is a read followed by a write of the
 * whole word; the driver keeps no copy of any register, and it is not safe against a second
 * agent changing the same register in between.
 *
 * Functions return DL_OK (0) or a negative dl_status value; the fault-log pop returns 1 when it
 * removed an entry and 0 when the log was empty.
 */
#ifndef DL_CLUSTER_H
#define DL_CLUSTER_H

#include <stdint.h>

#include "dl_cluster_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef uint32_t (*dl_read32_fn)(void *ctx, uint32_t addr);
typedef void (*dl_write32_fn)(void *ctx, uint32_t addr, uint32_t value);
/* One 64-bit write with all byte strobes (the slave port's work-queue push page); returns 0 for
 * an OK response, non-zero for an error response. */
typedef int (*dl_write64_fn)(void *ctx, uint32_t addr, uint64_t value);

enum dl_status {
  DL_OK = 0,
  DL_ERR_ID = -1,       /* a target's ID or configuration is not the expected one */
  DL_ERR_ARG = -2,      /* argument out of range for this configuration */
  DL_ERR_STATE = -3,    /* the cluster is not in a state that allows the request */
  DL_ERR_REJECTED = -4, /* the redundancy unit rejected an overlapping group */
  DL_ERR_FULL = -5,     /* a work-queue push was dropped (queue full or disabled) */
  DL_ERR_EMPTY = -6,    /* a try-pop found no eligible descriptor */
  DL_PENDING = 1        /* a split-lock entry is under way (the caller sleeps until ACTIVE) */
};

typedef struct {
  dl_read32_fn read32;
  dl_write32_fn write32;
  void *ctx;
  uint32_t periph_base; /* DL_CORE_PERIPH_BASE or DL_SLV_PERIPH_BASE */
  unsigned cores;       /* from cluster control CONFIG0 */
  unsigned classes;     /* QoS classes, from CONFIG0 */
  unsigned queues;      /* work queues, from CONFIG0 */
  unsigned pairs;       /* from the redundancy unit's CONFIG */
  unsigned triples;
} dl_cluster_t;

/* One fault-log entry (redundancy unit, FAULT_HEAD and FAULT_STAMP). */
typedef struct {
  unsigned code;  /* DL_FAULT_* */
  unsigned core;  /* core index */
  unsigned group; /* group slot */
  int multi;      /* more than one core flagged */
  uint32_t stamp; /* cycle stamp */
} dl_fault_entry_t;

/* Reads and checks the IDs of cluster control and the redundancy unit and the configuration
 * fields the driver needs. periph_base selects the view of every later access. */
int dl_cluster_init(dl_cluster_t *dl, dl_read32_fn read32, dl_write32_fn write32, void *ctx,
                    uint32_t periph_base);

/* Sets the boot address of a core that is not fetching yet, then its FETCH_EN bit. The address
 * must lie in the fabric region (instructions are fetched from there only) and be 2-byte
 * aligned. */
int dl_cluster_boot_core(const dl_cluster_t *dl, unsigned core, uint32_t boot_addr);

/* QoS class of a core slot's scratchpad requests (0 is the urgent class). */
int dl_cluster_set_core_class(const dl_cluster_t *dl, unsigned core, unsigned qos_class);

/* Weight of a level-2 class (1 .. classes - 1) in the bank arbiters; takes effect at the next
 * credit reload. */
int dl_cluster_set_class_weight(const dl_cluster_t *dl, unsigned qos_class, unsigned weight);

/* Urgent-grant limit and aging threshold (cycles, 0 turns aging off) of the bank arbiters. */
int dl_cluster_set_arbiter(const dl_cluster_t *dl, unsigned urgent_limit,
                           unsigned aging_threshold);

/* Form or split pair k (cores k, k + cores/2) or triple k (k, k + cores/3, k + 2 cores/3)
 * through the mode registers (Redundancy unit, Mode requests), then read the register back.
 * Forming:
 *   - no member fetches (FETCH_EN; for example after reset, before the cores start): every
 *     helper gets the main core's boot address, the group forms at once; DL_OK;
 *   - a member fetches, driver in the slave-port view: DL_ERR_STATE without a write (the unit
 *     accepts the entry of started cores from their main core only);
 *   - a member fetches, driver in the core view: the write is a split-lock entry request; the
 *     unit accepts it only from the main core (another requester: DL_ERR_REJECTED). Returns
 *     DL_OK once ACTIVE, DL_PENDING while the entry runs (the caller, the main core, must then
 *     sleep in WFI until the mode register shows ACTIVE, as dl_split_enter does, with its other
 *     interrupts quiet, and its helpers must run split_lock.S's helper save), DL_ERR_STATE when
 *     the entry was aborted.
 * Splitting is accepted from any requester: independent at once for cores not started, an exit
 * for a running group (helpers cleared: they boot from their own boot addresses and reload
 * what split_lock.S saved, the main core goes on), the split of a held group (every member
 * cleared), the abort of an entry. DL_OK when EN reads back 0.
 * REJECTED in the read-back gives DL_ERR_REJECTED (for example a group that overlaps an active
 * group of the other kind); an EN bit that does not follow the request gives DL_ERR_STATE. A
 * core keeps running once started, even if its FETCH_EN bit is cleared later, so the check
 * cannot see such a core: the unit then rejects the enable. */
int dl_cluster_form_pair(const dl_cluster_t *dl, unsigned pair);
int dl_cluster_split_pair(const dl_cluster_t *dl, unsigned pair);
int dl_cluster_form_triple(const dl_cluster_t *dl, unsigned triple);
int dl_cluster_split_triple(const dl_cluster_t *dl, unsigned triple);

/* Reads the oldest fault-log entry into *entry and removes it. Returns 1 when an entry was
 * removed, 0 when the log is empty, DL_ERR_STATE when the log reports an entry whose VALID bit
 * is clear. */
int dl_cluster_fault_pop(const dl_cluster_t *dl, dl_fault_entry_t *entry);

/* Returns 1 and clears the sticky OVERFLOW flag when a fault event was lost, else 0. */
int dl_cluster_fault_overflow(const dl_cluster_t *dl);

/* Fault outputs: bit g set while group slot g reports a fault; clear writes 1 to the bits of
 * mask. */
uint32_t dl_cluster_fault_outputs(const dl_cluster_t *dl);
void dl_cluster_fault_clear_outputs(const dl_cluster_t *dl, uint32_t mask);

/* Work queues (Work-queue dispatcher). Configuration from either view: dl_wq_config writes
 * QCFG[queue]'s enable, class, weight and affinity mask (bit c: core c may pop), keeping the
 * interrupt enables; dl_wq_set_marks writes QMARK[queue] and the two interrupt enables;
 * dl_wq_overflow returns 1 and clears the queue's sticky OVERFLOW flag when a push was dropped
 * on a full queue, else 0; dl_wq_occupancy reads the queue's occupancy (0 for an absent
 * queue). */
int dl_wq_config(const dl_cluster_t *dl, unsigned queue, int enable, unsigned qos_class,
                 unsigned weight, uint32_t affinity);
int dl_wq_set_marks(const dl_cluster_t *dl, unsigned queue, unsigned low, unsigned high,
                    int low_irq, int high_irq);
int dl_wq_overflow(const dl_cluster_t *dl, unsigned queue);
unsigned dl_wq_occupancy(const dl_cluster_t *dl, unsigned queue);

/* Host side, slave-port view only: pushes one 64-bit descriptor as one beat with all strobes
 * into the queue's push window (DL_WQ_PUSH(queue)) through write64. DL_OK, or DL_ERR_FULL when
 * the push was answered with an error (dropped: full, disabled), DL_ERR_ARG from the core view
 * (the push page is reachable from the slave port only) or for an absent queue. */
int dl_wq_push(const dl_cluster_t *dl, dl_write64_fn write64, unsigned queue, uint64_t desc);

/* Core side, core view only (DL_ERR_ARG otherwise): pops through the own pop block of the alias
 * page, so a group pops as its main logical core. Each stores the 64-bit descriptor (POP_HI
 * and the low word) and returns its queue (>= 0). dl_wq_pop blocks (the core sleeps until a
 * descriptor is there) and re-issues a withdrawn pop (RETRY: an enabled interrupt was pending;
 * with mstatus.MIE = 0 and such an interrupt pending it spins until the source clears);
 * dl_wq_try_pop returns DL_ERR_EMPTY when nothing is eligible. The _queue forms pop one queue
 * only (directed); a directed pop of a disabled queue, or one whose affinity lacks the core,
 * is answered with an access fault (a trap of the core). */
int dl_wq_pop(const dl_cluster_t *dl, uint64_t *desc);
int dl_wq_try_pop(const dl_cluster_t *dl, uint64_t *desc);
int dl_wq_pop_queue(const dl_cluster_t *dl, unsigned queue, uint64_t *desc);
int dl_wq_try_pop_queue(const dl_cluster_t *dl, unsigned queue, uint64_t *desc);

/* Core side, split_lock.S (Software, Split-lock routines): the main core's entry into its group
 * (mode_reg: the address of PAIR_MODE[k] or TRIPLE_MODE[k]; returns 0 as the group, 1 when
 * the request was rejected or the entry aborted) and the group's exit. The helper's save and
 * reload and the software re-synchronization (resync.S) are entered from boot.S, not called. */
int dl_split_enter(volatile uint32_t *mode_reg);
void dl_split_exit(volatile uint32_t *mode_reg);

#ifdef __cplusplus
}
#endif

#endif /* DL_CLUSTER_H */
