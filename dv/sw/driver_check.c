/*
 * driver_check.c: host test of the register driver sw/dl_cluster.c.
 *
 * The driver runs against a register model written here from the documents Registers
 * (cluster control) and Redundancy unit (section Registers): reset values, read-only and
 * write-1-to-clear behaviour, the mode registers with overlap rejection and the fault log.
 * Addresses and values in the expectations are typed from those documents, not taken from
 * sw/dl_cluster_regs.h, so that the header is checked too. Every access of the driver is
 * recorded; each check compares the return value, the model state and the exact sequence of
 * accesses. An access to an offset without a register, or a write to a read-only register of
 * the redundancy unit (an error there), is counted and fails the test.
 * Prints one line per failed check and ends with PASS or FAIL.
 */
#include <inttypes.h>
#include <stdio.h>
#include <string.h>

#include "dl_cluster.h"

/* ------------------------------------------------------------------------------------------ */
/* Register model                                                                             */
/* ------------------------------------------------------------------------------------------ */

#define MAX_ACCESSES 64
#define LOG_DEPTH 8

typedef struct {
  int write;
  uint32_t addr;
  uint32_t value;
} access_t;

typedef struct {
  unsigned head_word;
  uint32_t stamp;
} log_entry_t;

typedef struct {
  /* view and configuration */
  uint32_t periph_base;
  unsigned cores;
  unsigned classes;
  uint32_t config0;
  uint32_t hmr_config;
  uint32_t ctrl_id;
  /* cluster control state */
  uint32_t fetch_en;
  uint32_t boot_addr[8];
  uint32_t arb_ctrl;
  uint32_t class_weight;
  uint32_t core_class;
  uint32_t axqos_map;
  uint32_t fabric_upper;
  uint32_t irq_status;
  uint32_t irq_enable;
  /* redundancy unit state */
  uint32_t pair_mode[4];
  uint32_t triple_mode[2];
  int force_reject; /* the next enable request is rejected regardless of overlap */
  /* split-lock entry of started cores: the requester of the core view (-1: the slave port)
   * and what the read-back of an accepted entry shows (0 ENTRY, 1 ACTIVE, 2 aborted) */
  int requester;
  int entry_outcome;
  /* work queues: per queue QCFG, QMARK, flags (OVERFLOW, HIGH, LOW), the stored descriptors,
   * counters; per core the pop block's POP_HI and POP_STATUS; blocking pops of the core view
   * answered RETRY before the next one is served */
  unsigned queues;
  unsigned depth;
  uint32_t qcfg[8];
  uint32_t qmark[8];
  uint32_t qflags[8];
  uint64_t qdesc[8][4];
  unsigned qocc[8];
  uint32_t qpushed[8];
  uint32_t qpopped[8];
  uint32_t qdropped[8];
  uint32_t wq_overflow;
  uint32_t pop_hi[8];
  uint32_t pop_status[8];
  unsigned retry_next;
  log_entry_t log[LOG_DEPTH];
  unsigned log_count;
  int overflow;
  uint32_t fault_out;
  uint32_t cycle;
  /* access record */
  access_t acc[MAX_ACCESSES];
  unsigned n_acc;
  unsigned bus_errors;
} model_t;

static void model_reset(model_t *m, int board_mgmt, uint32_t periph_base)
{
  unsigned i;

  memset(m, 0, sizeof(*m));
  m->periph_base = periph_base;
  if (board_mgmt) {
    /* 3 cores, 2 MSHRs, 2 ways, 4 banks, 1 DMA channel, 2 queues, 2 classes */
    m->cores = 3;
    m->classes = 2;
    m->config0 = 0x22104223u;
    /* 3 cores, 1 pair, 1 triple, fault-log depth 8 */
    m->hmr_config = 0x00080113u;
  } else {
    /* 6 cores, 4 MSHRs, 4 ways, 16 banks, 4 DMA channels, 8 queues, 4 classes */
    m->cores = 6;
    m->classes = 4;
    m->config0 = 0x48410446u;
    m->hmr_config = 0x00080236u;
  }
  m->ctrl_id = 0x444C4343u;
  for (i = 0; i < 8; i++) {
    m->boot_addr[i] = 0x80000000u;
  }
  m->arb_ctrl = 0x00004004u;
  m->class_weight = 0x01010101u;
  m->core_class = board_mgmt ? 0x15u : 0x555u;
  m->axqos_map = 0x55555555u;
  m->requester = periph_base == 0x10200000u ? 0 : -1;
  m->queues = board_mgmt ? 2u : 8u;
  m->depth = board_mgmt ? 4u : 32u;
  for (i = 0; i < m->queues; i++) {
    m->qcfg[i] = board_mgmt ? 0x00070110u : 0x003F0110u;
    m->qmark[i] = m->depth;
  }
}

static unsigned pair_member(const model_t *m, unsigned k, unsigned j)
{
  return k + j * (m->cores / 2);
}

static unsigned triple_member(const model_t *m, unsigned k, unsigned j)
{
  return k + j * (m->cores / 3);
}

static uint32_t pair_mask(const model_t *m, unsigned k)
{
  return (1u << pair_member(m, k, 0)) | (1u << pair_member(m, k, 1));
}

static uint32_t triple_mask(const model_t *m, unsigned k)
{
  return (1u << triple_member(m, k, 0)) | (1u << triple_member(m, k, 1)) |
         (1u << triple_member(m, k, 2));
}

static void log_event(model_t *m, unsigned code, unsigned core, unsigned group)
{
  if (m->log_count == LOG_DEPTH) {
    m->overflow = 1;
    return;
  }
  m->log[m->log_count].head_word = 0x80000000u | (group << 16) | (core << 8) | code;
  m->log[m->log_count].stamp = m->cycle;
  m->log_count++;
}

static void bus_error(model_t *m)
{
  m->bus_errors++;
}

/* Mode request of the document: disabling is always accepted; enabling is rejected when a core
 * of the group is in an active group of the other kind. */
static void mode_request(model_t *m, int triple, unsigned k, uint32_t wdata)
{
  int en = (wdata & 1u) != 0u;
  uint32_t members = triple ? triple_mask(m, k) : pair_mask(m, k);
  uint32_t *reg = triple ? &m->triple_mode[k] : &m->pair_mode[k];
  int overlap = 0;
  unsigned j;

  if (en) {
    if (triple) {
      for (j = 0; j < m->cores / 2; j++) {
        overlap |= (m->pair_mode[j] & 1u) && (pair_mask(m, j) & members);
      }
    } else {
      for (j = 0; j < m->cores / 3; j++) {
        overlap |= (m->triple_mode[j] & 1u) && (triple_mask(m, j) & members);
      }
    }
  }
  if (en && (overlap || m->force_reject)) {
    m->force_reject = 0;
    *reg |= 0x100u;
    log_event(m, 7u, k, k);
    return;
  }
  /* An inactive group of started cores: an entry, accepted from its main core only. */
  if (en && (m->fetch_en & members) != 0u && (*reg & 2u) == 0u) {
    if (m->requester != (int)k) {
      *reg |= 0x100u;
      log_event(m, 7u, k, k);
      return;
    }
    *reg = m->entry_outcome == 0 ? 0x11u : (m->entry_outcome == 1 ? 0x3u : 0x200u);
    return;
  }
  /* Accepted: EN follows, REJECTED and the status field clear. */
  *reg = en ? 1u : 0u;
}

/* ------------------------------------------------------------------------------------------ */
/* Work-queue model (Work-queue dispatcher; Registers, Work queues). The dispatch choice is   */
/* simplified to the eligible queue of the lowest class, then the lowest index: the driver    */
/* does not depend on the choice, and the tests fill one eligible queue at a time.            */
/* ------------------------------------------------------------------------------------------ */

static int wq_eligible(const model_t *m, unsigned q, unsigned core)
{
  return q < m->queues && (m->qcfg[q] & 1u) && m->qocc[q] > 0u &&
         ((m->qcfg[q] >> 16) & (1u << core));
}

/* A pop by core: queue -1 dispatch, else directed; try: a try-pop. */
static uint32_t wq_pop(model_t *m, unsigned core, int queue, int try_pop)
{
  unsigned q;
  int chosen = -1;
  uint64_t d;

  if (queue >= 0) {
    if ((unsigned)queue >= m->queues || !(m->qcfg[queue] & 1u) ||
        !((m->qcfg[queue] >> 16) & (1u << core))) {
      m->pop_status[core] = 4u | ((uint32_t)queue << 8);
      m->bus_errors++; /* an access fault: the driver must not provoke one */
      return 0;
    }
    chosen = wq_eligible(m, (unsigned)queue, core) ? queue : -1;
  } else {
    unsigned cls;
    for (cls = 0; cls < 4 && chosen < 0; cls++) {
      for (q = 0; q < m->queues && chosen < 0; q++) {
        if (wq_eligible(m, q, core) && ((m->qcfg[q] >> 4) & 3u) == cls) {
          chosen = (int)q;
        }
      }
    }
  }
  if (!try_pop && m->retry_next > 0u) {
    m->retry_next--;
    m->pop_status[core] = 3u;
    return 0xFFFFFFFFu;
  }
  if (chosen < 0) {
    /* a blocking pop would park; the tests leave a descriptor or a retry for every one */
    if (!try_pop) {
      m->bus_errors++;
    }
    m->pop_status[core] = 2u;
    return 0xFFFFFFFFu;
  }
  d = m->qdesc[chosen][0];
  memmove(&m->qdesc[chosen][0], &m->qdesc[chosen][1], 3 * sizeof(d));
  m->qocc[chosen]--;
  m->qpopped[chosen]++;
  m->pop_hi[core] = (uint32_t)(d >> 32);
  m->pop_status[core] = 1u | ((uint32_t)chosen << 8);
  return (uint32_t)d;
}

static uint32_t pop_block_access(model_t *m, unsigned core, uint32_t off, int write)
{
  if (write) {
    return 0; /* read-only: ignored */
  }
  if (off == 0x00u || off == 0x04u) {
    return wq_pop(m, core, -1, off == 0x04u);
  }
  if (off == 0x08u) {
    return m->pop_hi[core];
  }
  if (off == 0x0Cu) {
    return m->pop_status[core];
  }
  if (off >= 0x20u && off < 0x60u && (off & 3u) == 0u) {
    return wq_pop(m, core, (int)((off & 0x1Fu) >> 2), off >= 0x40u);
  }
  bus_error(m);
  return 0;
}

static uint32_t wq_access(model_t *m, uint32_t off, int write, uint32_t v)
{
  if (off >= 0x100u && off < 0x100u + 0x20u * m->queues) {
    unsigned q = (off - 0x100u) / 0x20u;
    switch (off & 0x1Fu) {
    case 0x00:
      if (write) {
        m->qcfg[q] = v & (0x0300FF31u | ((((1u << m->cores) - 1u)) << 16));
      }
      return m->qcfg[q];
    case 0x04:
      if (write) {
        m->qmark[q] = v;
      }
      return m->qmark[q];
    case 0x08:
      if (write) {
        m->qflags[q] &= ~(v & 0x70000u);
      }
      return m->qocc[q] | m->qflags[q] | (m->qocc[q] == m->depth ? 0x80000u : 0u);
    case 0x0C: return m->qpushed[q];
    case 0x10: return m->qpopped[q];
    case 0x14: return m->qdropped[q];
    case 0x18: return 0;
    default: break;
    }
  }
  if (off >= 0x400u && off < 0x400u + 0x80u * m->cores) {
    return pop_block_access(m, (off - 0x400u) / 0x80u, off & 0x7Fu, write);
  }
  switch (off) {
  case 0x000: return 0x444C5751u;
  case 0x004: return m->queues | ((m->depth == 32u ? 5u : 2u) << 8) | (m->classes << 12) |
                     (m->cores << 16);
  case 0x008:
    if (write) {
      m->wq_overflow &= ~v;
    }
    return m->wq_overflow;
  case 0x00C:
  case 0x010:
  case 0x014: return 0;
  default: bus_error(m); return 0;
  }
}

static uint32_t ctrl_access(model_t *m, uint32_t off, int write, uint32_t v)
{
  if (off >= 0x040u && off < 0x040u + 4u * m->cores && (off & 3u) == 0u) {
    if (write) {
      m->boot_addr[(off - 0x040u) / 4u] = v;
    }
    return m->boot_addr[(off - 0x040u) / 4u];
  }
  switch (off) {
  case 0x000: return m->ctrl_id; /* RO: writes ignored */
  case 0x004: return 0x00010000u;
  case 0x008: return m->config0;
  case 0x00C: return 0x0B0A0E10u;
  case 0x010:
    if (write) {
      m->fetch_en = v & ((1u << m->cores) - 1u);
    }
    return m->fetch_en;
  case 0x014: return 0; /* WO pulse */
  case 0x018:
    if (write) {
      m->fabric_upper = v & 0x1FFu;
    }
    return m->fabric_upper;
  case 0x01C:
    if (write) {
      m->arb_ctrl = v & 0xFFFFu;
    }
    return m->arb_ctrl;
  case 0x020:
    if (write) {
      m->class_weight = v;
    }
    return m->class_weight;
  case 0x024:
    if (write) {
      m->core_class = v & ((1u << (2u * m->cores)) - 1u);
    }
    return m->core_class;
  case 0x028:
    if (write) {
      m->axqos_map = v;
    }
    return m->axqos_map;
  case 0x030:
    if (write) {
      m->irq_status &= ~v;
    }
    return m->irq_status;
  case 0x034:
    if (write) {
      m->irq_enable = v;
    }
    return m->irq_enable;
  case 0x038:
    if (write) {
      m->irq_status |= v;
    }
    return 0;
  default: bus_error(m); return 0;
  }
}

static uint32_t hmr_access(model_t *m, uint32_t off, int write, uint32_t v)
{
  unsigned pairs = m->cores / 2;
  unsigned triples = m->cores / 3;

  if (off >= 0x010u && off < 0x010u + 4u * pairs && (off & 3u) == 0u) {
    if (write) {
      mode_request(m, 0, (off - 0x010u) / 4u, v);
      return 0;
    }
    return m->pair_mode[(off - 0x010u) / 4u];
  }
  if (off >= 0x020u && off < 0x020u + 4u * triples && (off & 3u) == 0u) {
    if (write) {
      mode_request(m, 1, (off - 0x020u) / 4u, v);
      return 0;
    }
    return m->triple_mode[(off - 0x020u) / 4u];
  }
  switch (off) {
  case 0x000:
  case 0x004:
  case 0x008:
  case 0x044:
  case 0x048:
  case 0x054:
    if (write) {
      bus_error(m); /* read-only registers of this page answer an error on a write */
      return 0;
    }
    if (off == 0x000) {
      return 0x444C484Du;
    }
    if (off == 0x004) {
      return m->hmr_config;
    }
    if (off == 0x044) {
      return m->log_count ? m->log[0].head_word : 0u;
    }
    if (off == 0x048) {
      return m->log_count ? m->log[0].stamp : 0u;
    }
    return 0;
  case 0x040:
    if (write) {
      if (v & 2u) {
        m->overflow = 0;
      }
      return 0;
    }
    return (m->log_count ? 1u : 0u) | (m->overflow ? 2u : 0u) | (m->log_count << 8);
  case 0x04C:
    if (write && (v & 1u) && m->log_count) {
      memmove(&m->log[0], &m->log[1], (m->log_count - 1) * sizeof(m->log[0]));
      m->log_count--;
    }
    return 0;
  case 0x050:
    if (write) {
      m->fault_out &= ~v;
    }
    return m->fault_out;
  case 0x058: return 0;
  default: bus_error(m); return 0;
  }
}

static uint32_t model_access(model_t *m, uint32_t addr, int write, uint32_t v)
{
  uint32_t page;
  uint32_t off;

  m->cycle += 3;
  if (m->n_acc < MAX_ACCESSES) {
    m->acc[m->n_acc].write = write;
    m->acc[m->n_acc].addr = addr;
    m->acc[m->n_acc].value = v;
  }
  m->n_acc++;
  if (addr < m->periph_base || addr >= m->periph_base + 0x10000u) {
    bus_error(m);
    return 0;
  }
  page = (addr - m->periph_base) >> 12;
  off = (addr - m->periph_base) & 0xFFFu;
  if (page == 0) {
    return ctrl_access(m, off, write, v);
  }
  if (page == 1) {
    return hmr_access(m, off, write, v);
  }
  if (page == 5) {
    return wq_access(m, off, write, v);
  }
  /* the per-core alias page's work-queue sub-window: the requester's own pop block, from a
   * core only */
  if (page == 0xF && off >= 0x400u && off < 0x480u && m->requester >= 0) {
    return pop_block_access(m, (unsigned)m->requester, off - 0x400u, write);
  }
  bus_error(m);
  return 0;
}

/* The slave port's push page (0x21_0000 + 0x200 q), one 64-bit beat: 0 OK, 1 SLVERR. */
static int model_write64(void *ctx, uint32_t addr, uint64_t value)
{
  model_t *m = ctx;
  unsigned q;

  m->cycle += 3;
  if (m->n_acc < MAX_ACCESSES) {
    m->acc[m->n_acc].write = 2;
    m->acc[m->n_acc].addr = addr;
    m->acc[m->n_acc].value = (uint32_t)value;
  }
  m->n_acc++;
  if (m->periph_base != 0x00200000u || addr < 0x00210000u || (addr & 0x1FFu) != 0u) {
    bus_error(m);
    return 1;
  }
  q = (addr - 0x00210000u) / 0x200u;
  if (q >= m->queues || !(m->qcfg[q] & 1u) || m->qocc[q] >= m->depth || m->qocc[q] >= 4u) {
    if (q < m->queues) {
      m->qdropped[q]++;
      if ((m->qcfg[q] & 1u) && m->qocc[q] >= m->depth) {
        m->qflags[q] |= 0x10000u;
        m->wq_overflow |= 1u << q;
      }
    }
    return 1;
  }
  m->qdesc[q][m->qocc[q]++] = value;
  m->qpushed[q]++;
  return 0;
}

static uint32_t model_read32(void *ctx, uint32_t addr)
{
  model_t *m = ctx;
  uint32_t v = model_access(m, addr, 0, 0);

  if (m->n_acc <= MAX_ACCESSES) {
    m->acc[m->n_acc - 1].value = v;
  }
  return v;
}

static void model_write32(void *ctx, uint32_t addr, uint32_t value)
{
  model_access(ctx, addr, 1, value);
}

/* ------------------------------------------------------------------------------------------ */
/* Checks                                                                                     */
/* ------------------------------------------------------------------------------------------ */

static unsigned checks;
static unsigned failures;

static void check(int ok, const char *what)
{
  checks++;
  if (!ok) {
    failures++;
    printf("FAIL check: %s\n", what);
  }
}

#define R(a, v) {0, (a), (v)}
#define W(a, v) {1, (a), (v)}

/* Compares the recorded accesses with the expected ones and restarts the record. */
static void check_seq(model_t *m, const char *what, const access_t *exp, unsigned n)
{
  unsigned i;
  int ok = (m->n_acc == n);

  for (i = 0; ok && i < n; i++) {
    ok = (m->acc[i].write == exp[i].write) && (m->acc[i].addr == exp[i].addr) &&
         (m->acc[i].value == exp[i].value);
  }
  if (!ok) {
    printf("  %s: expected %u accesses, got %u\n", what, n, m->n_acc);
    for (i = 0; i < m->n_acc && i < MAX_ACCESSES; i++) {
      printf("    got %c 0x%08" PRIx32 " 0x%08" PRIx32 "\n", m->acc[i].write ? 'W' : 'R',
             m->acc[i].addr, m->acc[i].value);
    }
    for (i = 0; i < n; i++) {
      printf("    exp %c 0x%08" PRIx32 " 0x%08" PRIx32 "\n", exp[i].write ? 'W' : 'R',
             exp[i].addr, exp[i].value);
    }
  }
  check(ok, what);
  m->n_acc = 0;
}

#define CHECK_SEQ(m, what, ...)                                                     \
  do {                                                                              \
    const access_t exp_[] = {__VA_ARGS__};                                          \
    check_seq((m), (what), exp_, (unsigned)(sizeof(exp_) / sizeof(exp_[0])));       \
  } while (0)

#define CHECK_NO_ACCESS(m, what)      \
  do {                                \
    check((m)->n_acc == 0u, (what));  \
    (m)->n_acc = 0;                   \
  } while (0)

/* The header's constants against the documents' tables (each literal typed from them). */
#define HDR(expr, literal) check((uint32_t)(expr) == (uint32_t)(literal), #expr " == " #literal)

static void test_header_constants(void)
{
  /* address map (Registers; architecture, Address map) */
  HDR(DL_CORE_SPM_BASE, 0x10000000);
  HDR(DL_CORE_PERIPH_BASE, 0x10200000);
  HDR(DL_CORE_PERIPH_END, 0x102FFFFF);
  HDR(DL_CORE_FABRIC_BASE, 0x80000000);
  HDR(DL_SLV_PERIPH_BASE, 0x200000);
  HDR(DL_SLV_WINDOW_BYTES, 0x1000000);
  HDR(DL_SPM_BYTES_FLOW_OFFLOAD, 128 * 1024);
  HDR(DL_SPM_BYTES_BOARD_MGMT, 4 * 1024);
  HDR(DL_CORE_HMR_BASE, 0x10201000);
  HDR(DL_CORE_FABRIC_REGS_BASE, 0x10207000);
  HDR(DL_CORE_SPM_REGS_BASE, 0x10208000);
  HDR(DL_CORE_ALIAS_BASE, 0x1020F000);
  HDR(DL_SLV_HMR_BASE, 0x201000);
  HDR(DL_SLV_FABRIC_REGS_BASE, 0x207000);
  HDR(DL_SLV_SPM_REGS_BASE, 0x208000);
  HDR(DL_PAGE_ADDR(DL_SLV_PERIPH_BASE, DL_PAGE_SPM), 0x208000);
  HDR(DL_ALIAS_WQ_OFFSET, 0x400);
  HDR(DL_ALIAS_IRQ_OFFSET, 0x800);
  /* cluster control */
  HDR(DL_CTRL_CONFIG1, 0x00C);
  HDR(DL_CTRL_L1_INVAL, 0x014);
  HDR(DL_CTRL_FABRIC_UPPER, 0x018);
  HDR(DL_CTRL_FABRIC_UPPER_MASK, 0x1FF);
  HDR(DL_CTRL_ARB_CTRL_RESET, 0x00004004);
  HDR(DL_CTRL_ARB_CTRL_AGING_MASK, 0xFF00);
  HDR(DL_CTRL_CLASS_WEIGHT_RESET, 0x01010101);
  HDR(DL_CTRL_CLASS_WEIGHT_MASK(3), 0xFF000000);
  HDR(DL_CTRL_CORE_CLASS_RESET(6), 0x555);
  HDR(DL_CTRL_CORE_CLASS_RESET(3), 0x15);
  HDR(DL_CTRL_AXQOS_MAP, 0x028);
  HDR(DL_CTRL_AXQOS_MAP_RESET, 0x55555555);
  HDR(DL_CTRL_AXQOS_MAP_MASK(15), 0xC0000000);
  HDR(DL_CTRL_IRQ_STATUS, 0x030);
  HDR(DL_CTRL_IRQ_ENABLE, 0x034);
  HDR(DL_CTRL_IRQ_SET, 0x038);
  HDR(DL_CTRL_BOOT_ADDR(5), 0x054);
  HDR(DL_CTRL_BOOT_ADDR_RESET, 0x80000000);
  HDR(DL_CTRL_VERSION_RESET, 0x00010000);
  HDR(DL_CTRL_CONFIG0_BANKS_MASK, 0x000FF000);
  HDR(DL_CTRL_CONFIG1_LOG2_BANK_WORDS_SHIFT, 24);
  /* redundancy unit */
  HDR(DL_HMR_GROUP_STATUS, 0x008);
  HDR(DL_HMR_GROUP_STATUS_HELD_MASK, 0x00FF0000);
  HDR(DL_HMR_PAIR_MODE(2), 0x018);
  HDR(DL_HMR_TRIPLE_MODE(1), 0x024);
  HDR(DL_HMR_PAIR_MODE_HELD_MASK, 0x10000);
  HDR(DL_HMR_TRIPLE_MODE_OUTVOTED_MASK, 0x70000);
  HDR(DL_HMR_FAULT_STATUS_COUNT_MASK, 0x1F00);
  HDR(DL_HMR_FAULT_HEAD_MULTI_MASK, 0x01000000);
  HDR(DL_HMR_FAULT_CODE, 0x054);
  HDR(DL_HMR_FAULT_CODE_MASK(2), 0xF00);
  HDR(DL_HMR_IRQ_ENABLE, 0x058);
  HDR(DL_HMR_IRQ_ENABLE_LOG_MASK, 0x2);
  HDR(DL_HMR_CONFIG_LOG_DEPTH_MASK, 0x1F0000);
  HDR(DL_FAULT_DUAL_MISMATCH, 1);
  HDR(DL_FAULT_BACKUP_UNCORR, 4);
  HDR(DL_FAULT_RECOVERY_AGAIN, 6);
  HDR(DL_FAULT_MODE_REJECT, 7);
  /* work queues (Registers, Work queues; Work-queue dispatcher, Pop registers) */
  HDR(DL_CTRL_CONFIG0_QUEUES_MASK, 0x0F000000);
  HDR(DL_WQ_MAX_QUEUES, 8);
  HDR(DL_WQ_QCFG(3), 0x160);
  HDR(DL_WQ_QSTATUS(1), 0x128);
  HDR(DL_WQ_QCFG_AFFINITY_MASK, 0x00FF0000);
  HDR(DL_WQ_QCFG_LOW_IE_MASK, 0x02000000);
  HDR(DL_WQ_QMARK_LOW_SHIFT, 16);
  HDR(DL_WQ_OVERFLOW, 0x008);
  HDR(DL_WQ_PUSH(3), 0x210600);
  HDR(DL_CORE_WQ_ALIAS, 0x1020F400);
  HDR(DL_WQ_POP_BLOCK(2), 0x500);
  HDR(DL_WQ_TRYPOP, 0x04);
  HDR(DL_WQ_POP_HI, 0x08);
  HDR(DL_WQ_POP_STATUS, 0x0C);
  HDR(DL_WQ_QPOP(2), 0x28);
  HDR(DL_WQ_QTRYPOP(1), 0x44);
  HDR(DL_WQ_POP_STATUS_QUEUE_MASK, 0x700);
  HDR(DL_WQ_POP_RESULT_RETRY, 3);
  HDR(DL_WQ_EMPTY_VALUE, 0xFFFFFFFF);
  /* split-lock and software re-synchronization (Redundancy unit, Registers; Rapid recovery
   * unit, Registers; Unit interfaces, platform interrupts) */
  HDR(DL_HMR_SP(2), 0x088);
  HDR(DL_HMR_MODE_SL_STATE_MASK, 0x30);
  HDR(DL_HMR_MODE_ABORTED_MASK, 0x200);
  HDR(DL_IRQ_PLAT_HELPER_BIT, 16);
  HDR(DL_IRQ_PLAT_RECOVERY_BIT, 17);
  HDR(DL_REC_STATE_SW_WAIT, 4);
  HDR(DL_REC_STATE_SW_RELOAD, 5);
  HDR(DL_REC_GROUP_STATE(1), 0x014);
  HDR(DL_REC_GROUP_STATE_SW_RECOVERY_MASK, 0x10000);
  /* fabric regulators and counters (Fabric master, Registers and Sources) */
  HDR(DL_FAB_CTRL, 0x004);
  HDR(DL_FAB_AGE_LIMIT, 0x008);
  HDR(DL_FAB_AGE_LIMIT_RESET, 0x40);
  HDR(DL_FAB_INFO_CLASSES_MASK, 0x700);
  HDR(DL_FAB_INFO_MST_BYTES_MASK, 0xFF0000);
  HDR(DL_FAB_SRC_CTRL(11), 0x1B0);
  HDR(DL_FAB_SRC_RATE(1), 0x114);
  HDR(DL_FAB_SRC_BUCKET(0), 0x108);
  HDR(DL_FAB_SRC_TOKENS(2), 0x12C);
  HDR(DL_FAB_SRC_RATE_RESET, 0x100);
  HDR(DL_FAB_SRC_BUCKET_RESET, 0x10);
  HDR(DL_FAB_SRC_CTRL_QOS_OUT_MASK, 0xF000);
  HDR(DL_FAB_SRC_CTRL_RESET_REFILL_CORE, 8 << 8);
  HDR(DL_FAB_SRC_CTRL_RESET_DMA_DEBUG, 4 << 8);
  HDR(DL_FAB_SRC_CORE(4, 0), 5);
  HDR(DL_FAB_SRC_DEBUG(4, 6), 11);
  HDR(DL_FAB_SRC_DEBUG(1, 3), 5);
  HDR(DL_FAB_CLS_GRANTS(3), 0x230);
  HDR(DL_FAB_CLS_STALLS(1), 0x214);
  HDR(DL_FAB_CLS_MAXWAIT(2), 0x228);
  /* scratchpad counters (Interconnect, Registers) */
  HDR(DL_SPM_CTRL_FREEZE_MASK, 0x2);
  HDR(DL_SPM_INFO, 0x004);
  HDR(DL_SPM_INFO_CLASSES_MASK, 0xFF0000);
  HDR(DL_SPM_GRANTS(3), 0x028);
  HDR(DL_SPM_WAITS(3), 0x02C);
  HDR(DL_SPM_WAITS(0), 0x014);
}

/* Flow-offload, core view: page bases 0x1020_0000 (control) and 0x1020_1000 (redundancy). */
static void test_flow_offload_core_view(void)
{
  static model_t m;
  dl_cluster_t dl;
  dl_fault_entry_t e;
  uint32_t stamp;
  const uint32_t c = 0x10200000u;
  const uint32_t h = 0x10201000u;

  model_reset(&m, 0, 0x10200000u);
  check(dl_cluster_init(&dl, model_read32, model_write32, &m, 0x10200000u) == DL_OK, "init");
  check(dl.cores == 6 && dl.classes == 4 && dl.pairs == 3 && dl.triples == 2, "init fields");
  CHECK_SEQ(&m, "init sequence", R(c + 0x000, 0x444C4343u), R(c + 0x008, 0x48410446u),
            R(h + 0x000, 0x444C484Du), R(h + 0x004, 0x00080236u));

  /* Boot: boot address first, then the fetch-enable bit. */
  check(dl_cluster_boot_core(&dl, 2, 0x80001000u) == DL_OK, "boot core 2");
  CHECK_SEQ(&m, "boot core 2 sequence", R(c + 0x010, 0), W(c + 0x048, 0x80001000u),
            W(c + 0x010, 0x04u));
  check(m.boot_addr[2] == 0x80001000u && m.fetch_en == 0x04u, "boot core 2 state");
  check(dl_cluster_boot_core(&dl, 5, 0x80002002u) == DL_OK, "boot core 5");
  CHECK_SEQ(&m, "boot core 5 sequence", R(c + 0x010, 0x04u), W(c + 0x054, 0x80002002u),
            W(c + 0x010, 0x24u));
  check(dl_cluster_boot_core(&dl, 2, 0x80003000u) == DL_ERR_STATE, "boot a fetching core");
  CHECK_SEQ(&m, "boot a fetching core: read only", R(c + 0x010, 0x24u));
  check(m.boot_addr[2] == 0x80001000u, "boot address of a fetching core unchanged");
  check(dl_cluster_boot_core(&dl, 6, 0x80000000u) == DL_ERR_ARG, "boot core 6");
  check(dl_cluster_boot_core(&dl, 0, 0x10000000u) == DL_ERR_ARG, "boot from the scratchpad");
  check(dl_cluster_boot_core(&dl, 0, 0x80000001u) == DL_ERR_ARG, "boot from an odd address");
  CHECK_NO_ACCESS(&m, "rejected boot arguments: no access");

  /* Classes and weights: read-modify-write of the whole word. */
  check(dl_cluster_set_core_class(&dl, 3, 0) == DL_OK, "core 3 urgent");
  CHECK_SEQ(&m, "core class sequence", R(c + 0x024, 0x555u), W(c + 0x024, 0x515u));
  check(dl_cluster_set_core_class(&dl, 5, 3) == DL_OK, "core 5 class 3");
  CHECK_SEQ(&m, "core class 5 sequence", R(c + 0x024, 0x515u), W(c + 0x024, 0xD15u));
  check(dl_cluster_set_core_class(&dl, 1, 4) == DL_ERR_ARG, "class 4 of 4");
  check(dl_cluster_set_core_class(&dl, 6, 1) == DL_ERR_ARG, "core 6 of 6");
  CHECK_NO_ACCESS(&m, "rejected class arguments: no access");
  check(dl_cluster_set_class_weight(&dl, 2, 7) == DL_OK, "weight of class 2");
  CHECK_SEQ(&m, "weight sequence", R(c + 0x020, 0x01010101u), W(c + 0x020, 0x01070101u));
  check(dl_cluster_set_class_weight(&dl, 3, 255) == DL_OK, "weight of class 3");
  check(m.class_weight == 0xFF070101u, "weights state");
  m.n_acc = 0;
  check(dl_cluster_set_class_weight(&dl, 0, 1) == DL_ERR_ARG, "the urgent class has no weight");
  check(dl_cluster_set_class_weight(&dl, 4, 1) == DL_ERR_ARG, "class 4 of 4 weight");
  check(dl_cluster_set_class_weight(&dl, 1, 256) == DL_ERR_ARG, "weight above 255");
  CHECK_NO_ACCESS(&m, "rejected weight arguments: no access");
  check(dl_cluster_set_arbiter(&dl, 8, 0) == DL_OK, "arbiter settings");
  CHECK_SEQ(&m, "arbiter sequence", R(c + 0x01C, 0x4004u), W(c + 0x01C, 0x0008u));
  check(dl_cluster_set_arbiter(&dl, 256, 0) == DL_ERR_ARG, "urgent limit above 255");
  CHECK_NO_ACCESS(&m, "rejected arbiter arguments: no access");

  /* Groups: cores 2 and 5 fetch. From the core view (core 0 runs the driver) forming triple
   * 1 = (1, 3, 5) is a split-lock entry request, which the unit accepts from core 1 only: the
   * request is written, rejected and logged; no boot address is copied. */
  check(dl_cluster_form_triple(&dl, 1) == DL_ERR_REJECTED, "triple 1 entry from core 0");
  CHECK_SEQ(&m, "entry from another core: one write, read back", R(c + 0x010, 0x24u),
            W(h + 0x024, 1), R(h + 0x024, 0x100u));
  check(m.triple_mode[1] == 0x100u && m.log_count == 1, "entry from another core: rejected");
  /* A core runs until reset once started, so the groups are formed in a cluster fresh from
   * reset, before any FETCH_EN bit is set (Redundancy unit, Mode registers and overlap
   * rejection). */
  model_reset(&m, 0, 0x10200000u);
  check(dl_cluster_form_triple(&dl, 1) == DL_OK, "form triple 1");
  CHECK_SEQ(&m, "form triple 1 sequence", R(c + 0x010, 0), R(c + 0x044, 0x80000000u),
            W(c + 0x04C, 0x80000000u), W(c + 0x054, 0x80000000u), W(h + 0x024, 1),
            R(h + 0x024, 1));
  check(m.triple_mode[1] == 1u, "triple 1 enabled");
  /* Pair 1 = (1, 4) overlaps triple 1 in core 1: rejected by the unit. */
  check(dl_cluster_form_pair(&dl, 1) == DL_ERR_REJECTED, "pair 1 overlapping triple 1");
  CHECK_SEQ(&m, "rejected pair sequence", R(c + 0x010, 0), R(c + 0x044, 0x80000000u),
            W(c + 0x050, 0x80000000u), W(h + 0x014, 1), R(h + 0x014, 0x100u));
  check(m.pair_mode[1] == 0x100u, "pair 1 not enabled, REJECTED set");
  check(dl_cluster_form_pair(&dl, 0) == DL_ERR_REJECTED, "pair 0 overlapping in core 3");
  check(dl_cluster_form_pair(&dl, 2) == DL_ERR_REJECTED, "pair 2 overlapping in core 5");
  check(dl_cluster_form_triple(&dl, 0) == DL_OK, "triple 0 does not overlap triple 1");
  m.n_acc = 0;
  /* A rejection by the unit that no overlap explains is still reported. */
  check(dl_cluster_split_triple(&dl, 0) == DL_OK, "split triple 0");
  m.force_reject = 1;
  check(dl_cluster_form_triple(&dl, 0) == DL_ERR_REJECTED, "triple 0 rejected by the model");
  CHECK_SEQ(&m, "split and rejected triple sequence", R(c + 0x010, 0), W(h + 0x020, 0),
            R(h + 0x020, 0), R(c + 0x010, 0), R(c + 0x040, 0x80000000u),
            W(c + 0x048, 0x80000000u), W(c + 0x050, 0x80000000u), W(h + 0x020, 1),
            R(h + 0x020, 0x100u));
  check(dl_cluster_split_triple(&dl, 1) == DL_OK, "split triple 1");
  CHECK_SEQ(&m, "split triple 1 sequence", R(c + 0x010, 0), W(h + 0x024, 0), R(h + 0x024, 0));
  check(dl_cluster_form_pair(&dl, 1) == DL_OK, "pair 1 after the split");
  CHECK_SEQ(&m, "form pair 1 sequence", R(c + 0x010, 0), R(c + 0x044, 0x80000000u),
            W(c + 0x050, 0x80000000u), W(h + 0x014, 1), R(h + 0x014, 1));
  check(dl_cluster_form_pair(&dl, 3) == DL_ERR_ARG, "pair 3 of 3");
  check(dl_cluster_form_triple(&dl, 2) == DL_ERR_ARG, "triple 2 of 2");
  check(dl_cluster_split_pair(&dl, 3) == DL_ERR_ARG, "split pair 3 of 3");
  CHECK_NO_ACCESS(&m, "rejected group arguments: no access");

  /* Fault log: four rejections were logged (pairs 1, 0, 2, triple 0), oldest first. */
  check(m.log_count == 4, "model logged four rejections");
  stamp = m.log[0].stamp;
  check(dl_cluster_fault_pop(&dl, &e) == 1, "pop first entry");
  check(e.code == 7 && e.core == 1 && e.group == 1 && !e.multi && e.stamp == stamp,
        "first entry fields");
  CHECK_SEQ(&m, "pop sequence", R(h + 0x040, 0x401u), R(h + 0x044, 0x80010107u),
            R(h + 0x048, stamp), W(h + 0x04C, 1));
  check(dl_cluster_fault_pop(&dl, &e) == 1 && e.code == 7 && e.core == 0 && e.group == 0,
        "second entry");
  check(dl_cluster_fault_pop(&dl, &e) == 1 && e.core == 2 && e.group == 2, "third entry");
  check(dl_cluster_fault_pop(&dl, &e) == 1 && e.core == 0 && e.group == 0, "fourth entry");
  m.n_acc = 0;
  check(dl_cluster_fault_pop(&dl, &e) == 0, "empty log");
  CHECK_SEQ(&m, "empty pop sequence", R(h + 0x040, 0));
  m.log[0].head_word = 0x01040302u; /* MULTI, core 3, group 4, VALID clear */
  m.log[0].stamp = 77;
  m.log_count = 1;
  check(dl_cluster_fault_pop(&dl, &e) == DL_ERR_STATE, "entry without VALID");
  CHECK_SEQ(&m, "invalid entry: not popped", R(h + 0x040, 0x101u), R(h + 0x044, 0x01040302u));
  m.log[0].head_word = 0x81000402u; /* triple outvote, core 4, group 0, multi */
  check(dl_cluster_fault_pop(&dl, &e) == 1 && e.code == 2 && e.core == 4 && e.group == 0 &&
            e.multi && e.stamp == 77,
        "outvote entry with MULTI");
  m.n_acc = 0;
  check(dl_cluster_fault_overflow(&dl) == 0, "no overflow");
  CHECK_SEQ(&m, "overflow read only", R(h + 0x040, 0));
  m.overflow = 1;
  check(dl_cluster_fault_overflow(&dl) == 1 && m.overflow == 0, "overflow reported, cleared");
  CHECK_SEQ(&m, "overflow clear sequence", R(h + 0x040, 2u), W(h + 0x040, 2u));
  m.fault_out = 0x5u;
  check(dl_cluster_fault_outputs(&dl) == 0x5u, "fault outputs");
  dl_cluster_fault_clear_outputs(&dl, 0x4u);
  check(m.fault_out == 0x1u, "fault output 2 cleared");
  CHECK_SEQ(&m, "fault output sequence", R(h + 0x050, 0x5u), W(h + 0x050, 0x4u));

  check(m.bus_errors == 0, "no access to a missing register, no write to a read-only one");
}

static int never_write64(void *ctx, uint32_t addr, uint64_t value)
{
  (void)ctx;
  (void)addr;
  (void)value;
  return 1;
}

/* A push from the core view is refused before any access. */
static int push_from_core_view(const dl_cluster_t *dc)
{
  return dl_wq_push(dc, never_write64, 0, 1) == DL_ERR_ARG;
}

/* Groups of started cores (Redundancy unit, Mode requests, cases 4, 5 and 10): the split-lock
 * entry from the main core's own driver in the core view, the exit from any requester, and the
 * refusal from the slave-port view. */
static void test_started_groups(void)
{
  static model_t m;
  dl_cluster_t dl;
  const uint32_t c = 0x10200000u;
  const uint32_t h = 0x10201000u;
  unsigned i;

  model_reset(&m, 0, 0x10200000u);
  check(dl_cluster_init(&dl, model_read32, model_write32, &m, 0x10200000u) == DL_OK,
        "started: init");
  m.fetch_en = 0x3Fu;
  for (i = 0; i < 6; i++) {
    m.boot_addr[i] = 0x80000000u + 0x10000u * i;
  }
  m.requester = 1;
  m.n_acc = 0;
  /* Triple 1 = (1, 3, 5) from core 1: the entry starts (SL_STATE ENTRY). */
  m.entry_outcome = 0;
  check(dl_cluster_form_triple(&dl, 1) == DL_PENDING, "entry of triple 1 under way");
  CHECK_SEQ(&m, "entry sequence: no boot address copied", R(c + 0x010, 0x3Fu), W(h + 0x024, 1),
            R(h + 0x024, 0x11u));
  check(m.boot_addr[3] == 0x80030000u && m.boot_addr[5] == 0x80050000u,
        "entry: helpers keep their boot addresses");
  /* The read-back after the lock: ACTIVE. */
  m.triple_mode[1] = 0;
  m.entry_outcome = 1;
  check(dl_cluster_form_triple(&dl, 1) == DL_OK, "entry of triple 1 active");
  CHECK_SEQ(&m, "active entry sequence", R(c + 0x010, 0x3Fu), W(h + 0x024, 1),
            R(h + 0x024, 0x3u));
  /* An aborted entry reads IDLE with ABORTED. */
  m.triple_mode[1] = 0;
  m.entry_outcome = 2;
  check(dl_cluster_form_triple(&dl, 1) == DL_ERR_STATE, "aborted entry");
  m.n_acc = 0;
  /* Pair 0 = (0, 3) from core 1: not its main core, rejected. */
  check(dl_cluster_form_pair(&dl, 0) == DL_ERR_REJECTED, "pair 0 entry from core 1");
  check(m.pair_mode[0] == 0x100u, "pair 0 not entered");
  m.n_acc = 0;
  /* The exit of the running triple, accepted from any requester. */
  m.triple_mode[1] = 0x3u;
  check(dl_cluster_split_triple(&dl, 1) == DL_OK, "exit of running triple 1");
  CHECK_SEQ(&m, "exit sequence", R(c + 0x010, 0x3Fu), W(h + 0x024, 0), R(h + 0x024, 0));
  check(m.bus_errors == 0, "started: no bus error");

  /* The slave-port view: the host cannot enter a group of started cores (refused without a
   * write) but may split one. */
  model_reset(&m, 1, 0x00200000u);
  check(dl_cluster_init(&dl, model_read32, model_write32, &m, 0x00200000u) == DL_OK,
        "started, slave view: init");
  m.fetch_en = 0x7u;
  m.n_acc = 0;
  check(dl_cluster_form_triple(&dl, 0) == DL_ERR_STATE, "host entry of started triple 0");
  CHECK_SEQ(&m, "host entry: fetch-enable read only", R(0x00200010u, 0x7u));
  check(m.triple_mode[0] == 0u && m.log_count == 0, "host entry: nothing written");
  m.triple_mode[0] = 0x3u;
  check(dl_cluster_split_triple(&dl, 0) == DL_OK, "host exit of running triple 0");
  CHECK_SEQ(&m, "host exit sequence", R(0x00200010u, 0x7u), W(0x00201020u, 0),
            R(0x00201020u, 0));
  check(m.bus_errors == 0, "started, slave view: no bus error");
}

/* Work queues: configuration and pushes from the host (board-mgmt, slave-port view), pops from
 * a core (flow-offload, core view, through the alias page). */
static void test_work_queues(void)
{
  static model_t m;
  static model_t mc;
  dl_cluster_t dl;
  dl_cluster_t dc;
  uint64_t d;
  const uint32_t w = 0x00205000u;
  const uint32_t a = 0x1020F400u;
  const uint32_t wc = 0x10205000u;

  model_reset(&m, 1, 0x00200000u);
  check(dl_cluster_init(&dl, model_read32, model_write32, &m, 0x00200000u) == DL_OK &&
            dl.queues == 2,
        "wq: board-mgmt init, two queues");
  m.n_acc = 0;
  /* QCFG[1]: enable, class 0, weight 3, affinity core 2; the interrupt enables kept. */
  m.qcfg[1] |= 0x01000000u;
  check(dl_wq_config(&dl, 1, 1, 0, 3, 0x4u) == DL_OK, "wq: configure queue 1");
  CHECK_SEQ(&m, "wq: configure sequence", R(w + 0x120, 0x01070110u), W(w + 0x120, 0x01040301u));
  check(dl_wq_config(&dl, 2, 1, 0, 1, 1) == DL_ERR_ARG, "wq: queue 2 of 2");
  check(dl_wq_config(&dl, 0, 1, 2, 1, 1) == DL_ERR_ARG, "wq: class 2 of 2");
  check(dl_wq_config(&dl, 0, 1, 1, 256, 1) == DL_ERR_ARG, "wq: weight 256");
  check(dl_wq_config(&dl, 0, 1, 1, 1, 0x8u) == DL_ERR_ARG, "wq: affinity of core 3 of 3");
  CHECK_NO_ACCESS(&m, "wq: rejected configurations: no access");
  check(dl_wq_set_marks(&dl, 1, 1, 3, 1, 0) == DL_OK, "wq: watermarks of queue 1");
  CHECK_SEQ(&m, "wq: watermark sequence", W(w + 0x124, 0x00010003u), R(w + 0x120, 0x01040301u),
            W(w + 0x120, 0x02040301u));
  check(dl_wq_set_marks(&dl, 1, 0x10000u, 0, 0, 0) == DL_ERR_ARG, "wq: low mark above 16 bits");
  CHECK_NO_ACCESS(&m, "wq: rejected marks: no access");
  /* Pushes: one 64-bit beat into 0x21_0000 + 0x200 q; the fifth into a queue of four is
   * dropped (SLVERR) and sets OVERFLOW. */
  check(dl_wq_push(&dl, model_write64, 1, 0x1111222233334444ull) == DL_OK, "wq: push 1");
  CHECK_SEQ(&m, "wq: push sequence", {2, 0x00210200u, 0x33334444u});
  check(m.qocc[1] == 1 && m.qdesc[1][0] == 0x1111222233334444ull, "wq: pushed descriptor");
  check(dl_wq_push(&dl, model_write64, 1, 2) == DL_OK && dl_wq_push(&dl, model_write64, 1, 3) ==
            DL_OK && dl_wq_push(&dl, model_write64, 1, 4) == DL_OK,
        "wq: pushes 2 .. 4");
  check(dl_wq_push(&dl, model_write64, 1, 5) == DL_ERR_FULL, "wq: push into a full queue");
  check(dl_wq_push(&dl, model_write64, 0, 6) == DL_ERR_FULL, "wq: push into a disabled queue");
  check(dl_wq_push(&dl, model_write64, 2, 7) == DL_ERR_ARG, "wq: push into queue 2 of 2");
  m.n_acc = 0;
  check(dl_wq_occupancy(&dl, 1) == 4u, "wq: occupancy 4");
  CHECK_SEQ(&m, "wq: occupancy sequence", R(w + 0x128, 0x00090004u));
  check(dl_wq_overflow(&dl, 1) == 1 && m.wq_overflow == 0u, "wq: overflow reported, cleared");
  CHECK_SEQ(&m, "wq: overflow sequence", R(w + 0x008, 0x2u), W(w + 0x008, 0x2u));
  check(dl_wq_overflow(&dl, 0) == 0, "wq: no overflow on queue 0");
  m.n_acc = 0;
  check(dl_wq_pop(&dl, &d) == DL_ERR_ARG && dl_wq_try_pop(&dl, &d) == DL_ERR_ARG,
        "wq: no pop from the slave-port view");
  CHECK_NO_ACCESS(&m, "wq: slave-view pop: no access");
  check(m.bus_errors == 0, "wq: board-mgmt, no bus error");

  /* Pops from core 2 of flow-offload: queue 5 enabled for core 2 only. */
  model_reset(&mc, 0, 0x10200000u);
  check(dl_cluster_init(&dc, model_read32, model_write32, &mc, 0x10200000u) == DL_OK &&
            dc.queues == 8,
        "wq: flow-offload init, eight queues");
  mc.requester = 2;
  mc.qcfg[5] = 0x00040111u;
  mc.qdesc[5][0] = 0x00000001FFFFFFFFull; /* a descriptor whose low word is the empty value */
  mc.qdesc[5][1] = 0xCAFEF00D12345678ull;
  mc.qocc[5] = 2;
  mc.n_acc = 0;
  check(push_from_core_view(&dc), "wq: no push from the core view");
  check(dl_wq_pop(&dc, &d) == 5 && d == 0x00000001FFFFFFFFull,
        "wq: blocking pop of an all-ones low word");
  CHECK_SEQ(&mc, "wq: pop sequence (POP_STATUS tells the descriptor)", R(a + 0x00, 0xFFFFFFFFu),
            R(a + 0x0C, 0x501u), R(a + 0x08, 0x1u));
  /* A withdrawn pop (RETRY) is re-issued. */
  mc.retry_next = 1;
  check(dl_wq_pop(&dc, &d) == 5 && d == 0xCAFEF00D12345678ull, "wq: pop after a retry");
  CHECK_SEQ(&mc, "wq: retry sequence", R(a + 0x00, 0xFFFFFFFFu), R(a + 0x0C, 0x3u),
            R(a + 0x00, 0x12345678u), R(a + 0x0C, 0x501u), R(a + 0x08, 0xCAFEF00Du));
  check(dl_wq_try_pop(&dc, &d) == DL_ERR_EMPTY, "wq: try-pop of empty queues");
  CHECK_SEQ(&mc, "wq: empty try-pop sequence", R(a + 0x04, 0xFFFFFFFFu), R(a + 0x0C, 0x2u));
  mc.qdesc[5][0] = 0x0000000200000003ull;
  mc.qocc[5] = 1;
  check(dl_wq_try_pop_queue(&dc, 5, &d) == 5 && d == 0x0000000200000003ull,
        "wq: directed try-pop");
  CHECK_SEQ(&mc, "wq: directed try-pop sequence", R(a + 0x54, 0x3u), R(a + 0x0C, 0x501u),
            R(a + 0x08, 0x2u));
  mc.qdesc[5][0] = 0x0000000400000005ull;
  mc.qocc[5] = 1;
  check(dl_wq_pop_queue(&dc, 5, &d) == 5 && d == 0x0000000400000005ull, "wq: directed pop");
  CHECK_SEQ(&mc, "wq: directed pop sequence", R(a + 0x34, 0x5u), R(a + 0x0C, 0x501u),
            R(a + 0x08, 0x4u));
  check(dl_wq_pop_queue(&dc, 8, &d) == DL_ERR_ARG, "wq: directed pop of queue 8 of 8");
  CHECK_NO_ACCESS(&mc, "wq: rejected directed pop: no access");
  check(mc.qpopped[5] == 4u && mc.pop_status[2] == 0x501u, "wq: four pops counted");
  check(dl_wq_occupancy(&dc, 5) == 0u, "wq: queue 5 empty");
  CHECK_SEQ(&mc, "wq: core-view occupancy sequence", R(wc + 0x1A8, 0));
  check(mc.bus_errors == 0, "wq: flow-offload, no bus error");
}

/* Board-mgmt, slave-port view: page bases 0x20_0000 and 0x20_1000. */
static void test_board_mgmt_slave_view(void)
{
  static model_t m;
  dl_cluster_t dl;
  const uint32_t c = 0x00200000u;
  const uint32_t h = 0x00201000u;

  model_reset(&m, 1, 0x00200000u);
  check(dl_cluster_init(&dl, model_read32, model_write32, &m, 0x00200000u) == DL_OK,
        "board-mgmt init");
  check(dl.cores == 3 && dl.classes == 2 && dl.pairs == 1 && dl.triples == 1,
        "board-mgmt fields");
  m.n_acc = 0;
  check(dl_cluster_form_triple(&dl, 0) == DL_OK, "board-mgmt triple 0");
  CHECK_SEQ(&m, "board-mgmt triple sequence", R(c + 0x010, 0), R(c + 0x040, 0x80000000u),
            W(c + 0x044, 0x80000000u), W(c + 0x048, 0x80000000u), W(h + 0x020, 1),
            R(h + 0x020, 1));
  check(dl_cluster_form_pair(&dl, 0) == DL_ERR_REJECTED, "board-mgmt pair 0 overlaps");
  check(dl_cluster_form_pair(&dl, 1) == DL_ERR_ARG, "board-mgmt pair 1 of 1");
  m.n_acc = 0;
  check(dl_cluster_set_class_weight(&dl, 2, 1) == DL_ERR_ARG, "board-mgmt class 2 of 2");
  check(dl_cluster_set_core_class(&dl, 2, 0) == DL_OK, "board-mgmt core 2 urgent");
  CHECK_SEQ(&m, "board-mgmt class sequence", R(c + 0x024, 0x15u), W(c + 0x024, 0x05u));
  check(dl_cluster_boot_core(&dl, 3, 0x80000000u) == DL_ERR_ARG, "board-mgmt core 3 of 3");
  check(dl_cluster_boot_core(&dl, 1, 0x80000100u) == DL_OK, "board-mgmt boot core 1");
  CHECK_SEQ(&m, "board-mgmt boot sequence", R(c + 0x010, 0), W(c + 0x044, 0x80000100u),
            W(c + 0x010, 0x2u));
  check(m.bus_errors == 0, "board-mgmt: no bus error");

  /* A wrong ID stops the initialization before the redundancy unit is read. */
  model_reset(&m, 1, 0x00200000u);
  m.ctrl_id = 0x12345678u;
  check(dl_cluster_init(&dl, model_read32, model_write32, &m, 0x00200000u) == DL_ERR_ID,
        "wrong cluster-control ID");
  CHECK_SEQ(&m, "wrong ID sequence", R(c + 0x000, 0x12345678u));
  /* A redundancy-unit configuration that does not match the cluster's. */
  model_reset(&m, 1, 0x00200000u);
  m.hmr_config = 0x00080116u;
  check(dl_cluster_init(&dl, model_read32, model_write32, &m, 0x00200000u) == DL_ERR_ID,
        "redundancy unit with another core count");
}

int main(void)
{
  test_header_constants();
  test_flow_offload_core_view();
  test_started_groups();
  test_work_queues();
  test_board_mgmt_slave_view();
  if (failures != 0 || checks == 0) {
    printf("FAIL sw driver_check: %u of %u checks failed\n", failures, checks);
    return 1;
  }
  printf("PASS sw driver_check: %u checks\n", checks);
  return 0;
}
