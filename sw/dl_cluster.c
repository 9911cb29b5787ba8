/*
 * dl_cluster.c: register driver of the Dunlin-CC cluster (see dl_cluster.h). Freestanding: it
 * uses no library function and no division, so it builds for the cluster's cores without libgcc
 * and for a host.
 */
#include "dl_cluster.h"

static uint32_t ctrl_read(const dl_cluster_t *dl, uint32_t offset)
{
  return dl->read32(dl->ctx, DL_PAGE_ADDR(dl->periph_base, DL_PAGE_CLUSTER_CTRL) + offset);
}

static void ctrl_write(const dl_cluster_t *dl, uint32_t offset, uint32_t value)
{
  dl->write32(dl->ctx, DL_PAGE_ADDR(dl->periph_base, DL_PAGE_CLUSTER_CTRL) + offset, value);
}

static uint32_t hmr_read(const dl_cluster_t *dl, uint32_t offset)
{
  return dl->read32(dl->ctx, DL_PAGE_ADDR(dl->periph_base, DL_PAGE_HMR) + offset);
}

static void hmr_write(const dl_cluster_t *dl, uint32_t offset, uint32_t value)
{
  dl->write32(dl->ctx, DL_PAGE_ADDR(dl->periph_base, DL_PAGE_HMR) + offset, value);
}

/* Replaces the field of mask in the register at offset of cluster control. */
static void ctrl_update(const dl_cluster_t *dl, uint32_t offset, uint32_t mask, uint32_t field)
{
  uint32_t value = ctrl_read(dl, offset);

  ctrl_write(dl, offset, (value & ~mask) | (field & mask));
}

int dl_cluster_init(dl_cluster_t *dl, dl_read32_fn read32, dl_write32_fn write32, void *ctx,
                    uint32_t periph_base)
{
  uint32_t config0;
  uint32_t hmr_config;
  unsigned hmr_cores;

  dl->read32 = read32;
  dl->write32 = write32;
  dl->ctx = ctx;
  dl->periph_base = periph_base;
  dl->cores = 0;
  dl->classes = 0;
  dl->queues = 0;
  dl->pairs = 0;
  dl->triples = 0;

  if (ctrl_read(dl, DL_CTRL_ID) != DL_CTRL_ID_RESET) {
    return DL_ERR_ID;
  }
  config0 = ctrl_read(dl, DL_CTRL_CONFIG0);
  dl->cores = DL_FIELD_GET(config0, DL_CTRL_CONFIG0_CORES_MASK, DL_CTRL_CONFIG0_CORES_SHIFT);
  dl->classes =
      DL_FIELD_GET(config0, DL_CTRL_CONFIG0_CLASSES_MASK, DL_CTRL_CONFIG0_CLASSES_SHIFT);
  dl->queues = DL_FIELD_GET(config0, DL_CTRL_CONFIG0_QUEUES_MASK, DL_CTRL_CONFIG0_QUEUES_SHIFT);
  if (dl->cores < 3u || dl->cores > DL_MAX_CORES || dl->classes < 2u ||
      dl->classes > DL_MAX_CLASSES || dl->queues < 2u || dl->queues > DL_WQ_MAX_QUEUES) {
    return DL_ERR_ID;
  }

  if (hmr_read(dl, DL_HMR_ID) != DL_HMR_ID_RESET) {
    return DL_ERR_ID;
  }
  hmr_config = hmr_read(dl, DL_HMR_CONFIG);
  hmr_cores = DL_FIELD_GET(hmr_config, DL_HMR_CONFIG_CORES_MASK, DL_HMR_CONFIG_CORES_SHIFT);
  dl->pairs = DL_FIELD_GET(hmr_config, DL_HMR_CONFIG_PAIRS_MASK, DL_HMR_CONFIG_PAIRS_SHIFT);
  dl->triples =
      DL_FIELD_GET(hmr_config, DL_HMR_CONFIG_TRIPLES_MASK, DL_HMR_CONFIG_TRIPLES_SHIFT);
  /* pairs = cores / 2 and triples = cores / 3, checked without a division. */
  if (hmr_cores != dl->cores || 2u * dl->pairs > dl->cores || 2u * dl->pairs + 2u <= dl->cores ||
      3u * dl->triples > dl->cores || 3u * dl->triples + 3u <= dl->cores) {
    return DL_ERR_ID;
  }
  return DL_OK;
}

int dl_cluster_boot_core(const dl_cluster_t *dl, unsigned core, uint32_t boot_addr)
{
  uint32_t fetch_en;
  uint32_t bit;

  if (core >= dl->cores || boot_addr < DL_CORE_FABRIC_BASE || (boot_addr & 1u) != 0u) {
    return DL_ERR_ARG;
  }
  bit = UINT32_C(1) << core;
  fetch_en = ctrl_read(dl, DL_CTRL_FETCH_EN);
  if ((fetch_en & bit) != 0u) {
    return DL_ERR_STATE;
  }
  /* The boot address must be in place before the fetch enable rises. */
  ctrl_write(dl, DL_CTRL_BOOT_ADDR(core), boot_addr);
  ctrl_write(dl, DL_CTRL_FETCH_EN, fetch_en | bit);
  return DL_OK;
}

int dl_cluster_set_core_class(const dl_cluster_t *dl, unsigned core, unsigned qos_class)
{
  if (core >= dl->cores || qos_class >= dl->classes) {
    return DL_ERR_ARG;
  }
  ctrl_update(dl, DL_CTRL_CORE_CLASS, DL_CTRL_CORE_CLASS_MASK(core),
              (uint32_t)qos_class << DL_CTRL_CORE_CLASS_SHIFT(core));
  return DL_OK;
}

int dl_cluster_set_class_weight(const dl_cluster_t *dl, unsigned qos_class, unsigned weight)
{
  /* The urgent class is not weighted. */
  if (qos_class == DL_URGENT_CLASS || qos_class >= dl->classes || weight > 0xFFu) {
    return DL_ERR_ARG;
  }
  ctrl_update(dl, DL_CTRL_CLASS_WEIGHT, DL_CTRL_CLASS_WEIGHT_MASK(qos_class),
              (uint32_t)weight << DL_CTRL_CLASS_WEIGHT_SHIFT(qos_class));
  return DL_OK;
}

int dl_cluster_set_arbiter(const dl_cluster_t *dl, unsigned urgent_limit,
                           unsigned aging_threshold)
{
  if (urgent_limit > 0xFFu || aging_threshold > 0xFFu) {
    return DL_ERR_ARG;
  }
  ctrl_update(dl, DL_CTRL_ARB_CTRL,
              DL_CTRL_ARB_CTRL_URGENT_LIMIT_MASK | DL_CTRL_ARB_CTRL_AGING_MASK,
              DL_FIELD_PUT((uint32_t)urgent_limit, DL_CTRL_ARB_CTRL_URGENT_LIMIT_MASK,
                           DL_CTRL_ARB_CTRL_URGENT_LIMIT_SHIFT) |
                  DL_FIELD_PUT((uint32_t)aging_threshold, DL_CTRL_ARB_CTRL_AGING_MASK,
                               DL_CTRL_ARB_CTRL_AGING_SHIFT));
  return DL_OK;
}

/* Writes the mode register at offset with EN = enable for the group of main core main_core
 * whose member cores are in members, and reads back the outcome (Redundancy unit, Mode
 * requests). A group of cores that do not fetch forms at once; before it does, every helper
 * gets its main core's boot address (a core's fetch address follows its boot address while it
 * does not fetch, and the redundancy unit compares it). A group of started cores forms only
 * through the split-lock entry, which the unit accepts from the main core alone: from the
 * slave-port view the request is refused without a write; from the core view it is written,
 * the helpers keep their boot addresses (they boot from them at the exit), and an entry under
 * way returns DL_PENDING. A disable is accepted from any requester (an exit, a pending exit,
 * the split of a held group, or the abort of an entry). */
static int set_mode(const dl_cluster_t *dl, uint32_t offset, unsigned main_core,
                    uint32_t members, int enable)
{
  uint32_t mode;
  uint32_t want = enable ? DL_HMR_MODE_EN_MASK : 0u;
  int started = (ctrl_read(dl, DL_CTRL_FETCH_EN) & members) != 0u;

  if (enable && started && dl->periph_base != DL_CORE_PERIPH_BASE) {
    return DL_ERR_STATE;
  }
  if (enable && !started) {
    uint32_t boot_addr = ctrl_read(dl, DL_CTRL_BOOT_ADDR(main_core));
    for (unsigned core = main_core + 1u; core < dl->cores; core++) {
      if ((members & (UINT32_C(1) << core)) != 0u) {
        ctrl_write(dl, DL_CTRL_BOOT_ADDR(core), boot_addr);
      }
    }
  }
  hmr_write(dl, offset, want);
  /* write32 returns after the write's response (dl_cluster.h), and the new mode takes effect
   * in the cycle after the write is accepted, so this read sees the outcome. */
  mode = hmr_read(dl, offset);
  if ((mode & DL_HMR_MODE_REJECTED_MASK) != 0u) {
    return DL_ERR_REJECTED;
  }
  if (enable && started) {
    if ((mode & DL_HMR_MODE_ACTIVE_MASK) != 0u) {
      return DL_OK;
    }
    /* ENTRY or SYNC: the helpers save their state; the caller sleeps until ACTIVE. IDLE
     * without ACTIVE: the entry was aborted. */
    return (mode & DL_HMR_MODE_SL_STATE_MASK) != 0u ? DL_PENDING : DL_ERR_STATE;
  }
  if ((mode & DL_HMR_MODE_EN_MASK) != want) {
    return DL_ERR_STATE;
  }
  return DL_OK;
}

static int pair_mode(const dl_cluster_t *dl, unsigned pair, int enable)
{
  uint32_t members;

  if (pair >= dl->pairs) {
    return DL_ERR_ARG;
  }
  members = (UINT32_C(1) << pair) | (UINT32_C(1) << (pair + dl->pairs));
  return set_mode(dl, DL_HMR_PAIR_MODE(pair), pair, members, enable);
}

static int triple_mode(const dl_cluster_t *dl, unsigned triple, int enable)
{
  uint32_t members;

  if (triple >= dl->triples) {
    return DL_ERR_ARG;
  }
  members = (UINT32_C(1) << triple) | (UINT32_C(1) << (triple + dl->triples)) |
            (UINT32_C(1) << (triple + 2u * dl->triples));
  return set_mode(dl, DL_HMR_TRIPLE_MODE(triple), triple, members, enable);
}

int dl_cluster_form_pair(const dl_cluster_t *dl, unsigned pair)
{
  return pair_mode(dl, pair, 1);
}

int dl_cluster_split_pair(const dl_cluster_t *dl, unsigned pair)
{
  return pair_mode(dl, pair, 0);
}

int dl_cluster_form_triple(const dl_cluster_t *dl, unsigned triple)
{
  return triple_mode(dl, triple, 1);
}

int dl_cluster_split_triple(const dl_cluster_t *dl, unsigned triple)
{
  return triple_mode(dl, triple, 0);
}

int dl_cluster_fault_pop(const dl_cluster_t *dl, dl_fault_entry_t *entry)
{
  uint32_t status = hmr_read(dl, DL_HMR_FAULT_STATUS);
  uint32_t head;

  if ((status & DL_HMR_FAULT_STATUS_NOT_EMPTY_MASK) == 0u) {
    return 0;
  }
  head = hmr_read(dl, DL_HMR_FAULT_HEAD);
  if ((head & DL_HMR_FAULT_HEAD_VALID_MASK) == 0u) {
    return DL_ERR_STATE;
  }
  entry->code = DL_FIELD_GET(head, DL_HMR_FAULT_HEAD_CODE_MASK, DL_HMR_FAULT_HEAD_CODE_SHIFT);
  entry->core = DL_FIELD_GET(head, DL_HMR_FAULT_HEAD_CORE_MASK, DL_HMR_FAULT_HEAD_CORE_SHIFT);
  entry->group =
      DL_FIELD_GET(head, DL_HMR_FAULT_HEAD_GROUP_MASK, DL_HMR_FAULT_HEAD_GROUP_SHIFT);
  entry->multi = (head & DL_HMR_FAULT_HEAD_MULTI_MASK) != 0u;
  /* Reading never pops: the stamp still belongs to the same entry. */
  entry->stamp = hmr_read(dl, DL_HMR_FAULT_STAMP);
  hmr_write(dl, DL_HMR_FAULT_POP, DL_HMR_FAULT_POP_GO_MASK);
  return 1;
}

int dl_cluster_fault_overflow(const dl_cluster_t *dl)
{
  if ((hmr_read(dl, DL_HMR_FAULT_STATUS) & DL_HMR_FAULT_STATUS_OVERFLOW_MASK) == 0u) {
    return 0;
  }
  hmr_write(dl, DL_HMR_FAULT_STATUS, DL_HMR_FAULT_STATUS_OVERFLOW_MASK);
  return 1;
}

uint32_t dl_cluster_fault_outputs(const dl_cluster_t *dl)
{
  return hmr_read(dl, DL_HMR_FAULT_OUT);
}

void dl_cluster_fault_clear_outputs(const dl_cluster_t *dl, uint32_t mask)
{
  hmr_write(dl, DL_HMR_FAULT_OUT, mask);
}

/* ------------------------------------------------------------------------------------------ */
/* Work queues (Work-queue dispatcher; Registers, Work queues)                                 */
/* ------------------------------------------------------------------------------------------ */

static uint32_t wq_read(const dl_cluster_t *dl, uint32_t offset)
{
  return dl->read32(dl->ctx, DL_PAGE_ADDR(dl->periph_base, DL_PAGE_WQ) + offset);
}

static void wq_write(const dl_cluster_t *dl, uint32_t offset, uint32_t value)
{
  dl->write32(dl->ctx, DL_PAGE_ADDR(dl->periph_base, DL_PAGE_WQ) + offset, value);
}

int dl_wq_config(const dl_cluster_t *dl, unsigned queue, int enable, unsigned qos_class,
                 unsigned weight, uint32_t affinity)
{
  uint32_t qcfg;

  if (queue >= dl->queues || qos_class >= dl->classes || weight > 0xFFu ||
      (affinity >> dl->cores) != 0u) {
    return DL_ERR_ARG;
  }
  qcfg = wq_read(dl, DL_WQ_QCFG(queue));
  qcfg &= ~(DL_WQ_QCFG_EN_MASK | DL_WQ_QCFG_CLASS_MASK | DL_WQ_QCFG_WEIGHT_MASK |
            DL_WQ_QCFG_AFFINITY_MASK);
  qcfg |= (enable ? DL_WQ_QCFG_EN_MASK : 0u) |
          DL_FIELD_PUT((uint32_t)qos_class, DL_WQ_QCFG_CLASS_MASK, DL_WQ_QCFG_CLASS_SHIFT) |
          DL_FIELD_PUT((uint32_t)weight, DL_WQ_QCFG_WEIGHT_MASK, DL_WQ_QCFG_WEIGHT_SHIFT) |
          DL_FIELD_PUT(affinity, DL_WQ_QCFG_AFFINITY_MASK, DL_WQ_QCFG_AFFINITY_SHIFT);
  wq_write(dl, DL_WQ_QCFG(queue), qcfg);
  return DL_OK;
}

int dl_wq_set_marks(const dl_cluster_t *dl, unsigned queue, unsigned low, unsigned high,
                    int low_irq, int high_irq)
{
  uint32_t qcfg;

  if (queue >= dl->queues || low > 0xFFFFu || high > 0xFFFFu) {
    return DL_ERR_ARG;
  }
  wq_write(dl, DL_WQ_QMARK(queue),
           DL_FIELD_PUT((uint32_t)high, DL_WQ_QMARK_HIGH_MASK, DL_WQ_QMARK_HIGH_SHIFT) |
               DL_FIELD_PUT((uint32_t)low, DL_WQ_QMARK_LOW_MASK, DL_WQ_QMARK_LOW_SHIFT));
  qcfg = wq_read(dl, DL_WQ_QCFG(queue));
  qcfg &= ~(DL_WQ_QCFG_HIGH_IE_MASK | DL_WQ_QCFG_LOW_IE_MASK);
  qcfg |= (high_irq ? DL_WQ_QCFG_HIGH_IE_MASK : 0u) | (low_irq ? DL_WQ_QCFG_LOW_IE_MASK : 0u);
  wq_write(dl, DL_WQ_QCFG(queue), qcfg);
  return DL_OK;
}

int dl_wq_push(const dl_cluster_t *dl, dl_write64_fn write64, unsigned queue, uint64_t desc)
{
  if (dl->periph_base != DL_SLV_PERIPH_BASE || queue >= dl->queues) {
    return DL_ERR_ARG;
  }
  /* One 64-bit beat with all strobes per descriptor; an error response means dropped. */
  return write64(dl->ctx, DL_WQ_PUSH(queue), desc) == 0 ? DL_OK : DL_ERR_FULL;
}

int dl_wq_overflow(const dl_cluster_t *dl, unsigned queue)
{
  uint32_t bit;

  if (queue >= dl->queues) {
    return DL_ERR_ARG;
  }
  bit = UINT32_C(1) << queue;
  if ((wq_read(dl, DL_WQ_OVERFLOW) & bit) == 0u) {
    return 0;
  }
  wq_write(dl, DL_WQ_OVERFLOW, bit);
  return 1;
}

unsigned dl_wq_occupancy(const dl_cluster_t *dl, unsigned queue)
{
  if (queue >= dl->queues) {
    return 0;
  }
  return DL_FIELD_GET(wq_read(dl, DL_WQ_QSTATUS(queue)), DL_WQ_QSTATUS_OCC_MASK,
                      DL_WQ_QSTATUS_OCC_SHIFT);
}

/* One pop read at offset of the own pop block (alias page). A low word other than the empty
 * value is a descriptor; the empty value is a descriptor only when POP_STATUS says DESC.
 * Returns the queue (>= 0), DL_WQ_RETRY_READ for a withdrawn blocking pop, DL_ERR_EMPTY for an
 * empty try-pop. */
#define DL_WQ_RETRY_READ (-100)

static int pop_once(const dl_cluster_t *dl, uint32_t offset, uint64_t *desc)
{
  uint32_t base = DL_CORE_WQ_ALIAS;
  uint32_t low = dl->read32(dl->ctx, base + offset);
  uint32_t status = dl->read32(dl->ctx, base + DL_WQ_POP_STATUS);
  uint32_t result =
      DL_FIELD_GET(status, DL_WQ_POP_STATUS_RESULT_MASK, DL_WQ_POP_STATUS_RESULT_SHIFT);

  if (low != DL_WQ_EMPTY_VALUE || result == DL_WQ_POP_RESULT_DESC) {
    *desc = ((uint64_t)dl->read32(dl->ctx, base + DL_WQ_POP_HI) << 32) | low;
    return (int)DL_FIELD_GET(status, DL_WQ_POP_STATUS_QUEUE_MASK, DL_WQ_POP_STATUS_QUEUE_SHIFT);
  }
  if (result == DL_WQ_POP_RESULT_RETRY) {
    return DL_WQ_RETRY_READ;
  }
  return result == DL_WQ_POP_RESULT_EMPTY ? DL_ERR_EMPTY : DL_ERR_STATE;
}

static int pop(const dl_cluster_t *dl, uint32_t offset, uint64_t *desc)
{
  int r;

  if (dl->periph_base != DL_CORE_PERIPH_BASE) {
    return DL_ERR_ARG;
  }
  do {
    r = pop_once(dl, offset, desc);
  } while (r == DL_WQ_RETRY_READ);
  return r;
}

int dl_wq_pop(const dl_cluster_t *dl, uint64_t *desc)
{
  return pop(dl, DL_WQ_POP, desc);
}

int dl_wq_try_pop(const dl_cluster_t *dl, uint64_t *desc)
{
  return pop(dl, DL_WQ_TRYPOP, desc);
}

int dl_wq_pop_queue(const dl_cluster_t *dl, unsigned queue, uint64_t *desc)
{
  if (queue >= dl->queues) {
    return DL_ERR_ARG;
  }
  return pop(dl, DL_WQ_QPOP(queue), desc);
}

int dl_wq_try_pop_queue(const dl_cluster_t *dl, unsigned queue, uint64_t *desc)
{
  if (queue >= dl->queues) {
    return DL_ERR_ARG;
  }
  return pop(dl, DL_WQ_QTRYPOP(queue), desc);
}
