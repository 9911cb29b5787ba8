/* top_wq: one core's side of the top-level work-queue tests (top_test_wq). Built once per core
   with the macros of top_prog.S and NUM_CORES, NUM_QUEUES. main runs the unit part
   (tb_unit_begin .. tb_unit_end, left out of the Spike comparison, see top_unit.h), then the
   workload of top_prog.S.

   The unit part pops descriptors until it pops a terminate descriptor. Pop kinds in turn
   (the host's flag word 1: bit 0 blocking pops only, bit 1 try-pops only, TRYPOP and directed
   QTRYPOP, so that the core never parks): blocking POP (alias page) most
   of the time, TRYPOP, a directed QTRYPOP of a queue whose QCFG shows it enabled with the core's
   affinity bit, and a blocking POP through the core's pop block on the page. A blocking pop
   answered with the retry value is re-issued when POP_STATUS says RETRY; an empty try-pop
   (EMPTY) counts and goes on. Descriptors as the host makes them (top_test_wq):
     low word  [31:29] queue, [28:0] serial (never all ones)
     high word [31:24] 0x5A (work) or 0xE7 (terminate), [23:16] affinity mask of the queue,
               [15:0] serial
   Checks per descriptor: POP_STATUS = DESC with the queue of the low word, POP_HI = the high
   word, the core's bit in the affinity mask, a directed pop from the queue it named.
   Results: descriptors, sum of low words, XOR of high words, empty try-pops, retries, directed
   pops, the last POP_STATUS. Exit codes 0x21 .. 0x2f. */
#include <stdint.h>

#include "top_unit.h"

#ifndef NUM_CORES
#define NUM_CORES 6
#endif
#ifndef NUM_QUEUES
#define NUM_QUEUES 8
#endif

#define RES_PHASE    0
#define RES_COUNT    1
#define RES_SUM_LO   2
#define RES_XOR_HI   3
#define RES_EMPTY    4
#define RES_RETRY    5
#define RES_DIRECTED 6
#define RES_STATUS   7
#define FLAG_MODE 1

#define RES(i)  REG(UNIT_RES + 4 * (i))
#define FLAG(i) REG(UNIT_FLAGS + 4 * (i))

#define TAG_WORK      0x5Au
#define TAG_TERMINATE 0xE7u

int prog_main(void);

#ifdef TOP_SPIKE_REF
const volatile uint32_t tb_unit_ref = 1;
#else
const volatile uint32_t tb_unit_ref = 0;
#endif

__asm__(
    "  .section .text.unit, \"ax\"\n"
    "  .balign 4\n"
    "  .globl tb_unit_begin\n"
    "tb_unit_begin:\n");

/* One pop of the given kind: 1 with a descriptor in lo/hi, 0 without (empty try-pop). A
   blocking pop is re-issued on RETRY. */
UNIT_FN static int pop_one(uint32_t kind, uint32_t queue, uint32_t *lo, uint32_t *hi,
                           int *rc) {
  uint32_t v;
  uint32_t status;
  for (;;) {
    switch (kind) {
      case 1: v = REG(OWN_TRYPOP); break;
      case 2: v = REG(OWN_QTRYPOP(queue)); break;
      case 3: v = REG(WQ_POP_BLOCK(CORE_ID)); break;
      default: v = REG(OWN_POP); break;
    }
    status = REG(OWN_POP_STATUS);
    RES(RES_STATUS) = status;
    if (POP_RESULT(status) == POP_DESC) break;
    if (v != RETRY_VALUE) {
      *rc = 0x21;
      return 0;
    }
    if (POP_RESULT(status) == POP_EMPTY) {
      if ((kind != 1) && (kind != 2)) *rc = 0x22;
      RES(RES_EMPTY)++;
      return 0;
    }
    if (POP_RESULT(status) != POP_RETRY) {
      *rc = 0x23;
      return 0;
    }
    if ((kind == 1) || (kind == 2)) {
      *rc = 0x24;
      return 0;
    }
    RES(RES_RETRY)++;
  }
  *lo = v;
  *hi = REG(OWN_POP_HI);
  if (POP_QUEUE(status) != (v >> 29)) *rc = 0x25;
  if ((kind == 2) && (POP_QUEUE(status) != queue)) *rc = 0x26;
  if (((*hi >> 16) & (1u << CORE_ID)) == 0) *rc = 0x27;
  if ((*hi & 0xFFFFu) != (v & 0xFFFFu)) *rc = 0x28;
  return 1;
}

/* A queue the core may pop from (enabled, its affinity bit), from a rotating start; -1 none. */
UNIT_FN static int eligible_queue(uint32_t start) {
  for (uint32_t i = 0; i < NUM_QUEUES; i++) {
    uint32_t q = (start + i) % NUM_QUEUES;
    uint32_t cfg = REG(WQ_QCFG(q));
    if ((cfg & 1u) && ((cfg >> 16) & (1u << CORE_ID))) return (int)q;
  }
  return -1;
}

UNIT_FN static int unit_body(void) {
  int rc;
  uint32_t n;
  uint32_t blocking_only;
  uint32_t try_only;
  if (tb_unit_ref != 0) return 0;
  for (int i = 0; i < 16; i++) RES(i) = 0;
  RES(RES_PHASE) = 1;
  rc = 0;
  n  = 0;
  blocking_only = FLAG(FLAG_MODE) & 1u;
  try_only      = (FLAG(FLAG_MODE) >> 1) & 1u;
  for (;;) {
    uint32_t lo;
    uint32_t hi;
    uint32_t kind;
    uint32_t queue;
    int q;
    if (try_only) kind = (n % 4u == 3u) ? 2u : 1u;
    else if (blocking_only) kind = 0;
    else kind = (n % 8u == 5u) ? 1u : (n % 8u == 6u) ? 2u : (n % 8u == 7u) ? 3u : 0u;
    queue = 0;
    if (kind == 2) {
      q = eligible_queue(n + CORE_ID);
      if (q < 0) kind = 1;
      else queue = (uint32_t)q;
    }
    n++;
    if (!pop_one(kind, queue, &lo, &hi, &rc)) {
      if (rc != 0) break;
      continue;
    }
    if (rc != 0) break;
    if ((hi >> 24) == TAG_TERMINATE) break;
    if ((hi >> 24) != TAG_WORK) {
      rc = 0x29;
      break;
    }
    RES(RES_COUNT)++;
    RES(RES_SUM_LO) += lo;
    RES(RES_XOR_HI) ^= hi;
    if (kind == 2) RES(RES_DIRECTED)++;
  }
  if (rc == 0) RES(RES_PHASE) = 4;
  return rc;
}

__asm__(
    "  .section .text.unit, \"ax\"\n"
    "  .globl tb_unit_end\n"
    "tb_unit_end:\n"
    "  .text\n");

int main(void) {
  int rc;
  rc = unit_body();
  if (rc != 0) return rc;
  return prog_main();
}
