/* top_driver: the register driver of sw/ (dl_cluster.c, dl_cluster.h) run by every core on the
   cluster's own registers through the core view (top-level test top_driver). Built once per
   core with the macros of top_prog.S and NUM_CORES, NUM_CLASSES, NUM_QUEUES; main runs the
   unit part (tb_unit_begin .. tb_unit_end, left out of the Spike comparison: the driver's code
   is compiled into it, see below), then the workload of top_prog.S.

   Every core: dl_cluster_init in the core view (IDs and configuration against the values
   typed here from the registers document); the argument and state errors of
   dl_cluster_boot_core (its own core runs), dl_cluster_set_core_class,
   dl_cluster_set_class_weight, dl_cluster_set_arbiter, dl_wq_config, dl_wq_push (core view);
   the fault state of a run without faults (dl_cluster_fault_outputs, _fault_overflow,
   _fault_pop); one blocking dl_wq_pop of the descriptors that the host pushed into queue 1
   before boot (one per core: low word the serial 1 .. cores, high word 0xD1 << 24 | serial),
   and dl_wq_occupancy of queue 1 (at most the cores minus one left after its own pop).
   Core 0 also: dl_cluster_set_core_class (the last core to class 1), _set_class_weight
   (class 1 to 3), _set_arbiter (limit 5, aging 32), dl_wq_config of queue 0 (enabled, class 1,
   weight 2, only core 0), dl_wq_set_marks of queue 0, dl_wq_try_pop_queue of the empty queue 0
   (DL_ERR_EMPTY), dl_wq_overflow of queue 0.
   The test bench applies every committed store of the cores to the cluster model (the work
   queues' and the alias page's accesses go to the unit models through the unit monitor) and
   reads every register through the slave port at the end; expected values come from the
   model, the values typed here and the unit models' prediction of every pop.

   The driver is compiled into this file (#include) between the labels of the unit part: with
   -fno-toplevel-reorder -fno-reorder-functions -fno-reorder-blocks-and-partition its functions
   and the unit functions below are emitted into .text in source order, and main goes to
   .text.startup. A driver function outside the range would be compared with Spike, whose
   reference build never runs it, and fail the test.
   Exit codes 0x51 .. 0x5f (the failing step). */
#include <stdint.h>

#include "top_unit.h"

#ifndef NUM_CORES
#define NUM_CORES 6
#endif
#ifndef NUM_CLASSES
#define NUM_CLASSES 4
#endif
#ifndef NUM_QUEUES
#define NUM_QUEUES 8
#endif

#define PUSH_QUEUE  1u
#define PUSH_TAG    0xD1u
#define OWN_QUEUE   0u

int prog_main(void);

#ifdef TOP_SPIKE_REF
const volatile uint32_t tb_unit_ref = 1;
#else
const volatile uint32_t tb_unit_ref = 0;
#endif

__asm__(
    "  .text\n"
    "  .balign 4\n"
    "  .globl tb_unit_begin\n"
    "tb_unit_begin:\n");

#include "dl_cluster.c"

/* The platform functions of the core view: plain loads and stores (a store blocks until its
   response, so a later read sees it). */
static __attribute__((noinline)) uint32_t core_read32(void *ctx, uint32_t addr) {
  (void)ctx;
  return REG(addr);
}

static __attribute__((noinline)) void core_write32(void *ctx, uint32_t addr, uint32_t value) {
  (void)ctx;
  REG(addr) = value;
}

static int write64_called;

/* dl_wq_push must refuse the core view without calling it. */
static __attribute__((noinline)) int core_write64(void *ctx, uint32_t addr, uint64_t value) {
  (void)ctx;
  (void)addr;
  (void)value;
  write64_called = 1;
  return 0;
}

static __attribute__((noinline)) int common_steps(dl_cluster_t *dl) {
  dl_fault_entry_t entry;
  uint64_t desc;
  int q;
  if (dl_cluster_init(dl, core_read32, core_write32, 0, DL_CORE_PERIPH_BASE) != DL_OK) {
    return 0x51;
  }
  if (dl->cores != NUM_CORES || dl->classes != NUM_CLASSES || dl->queues != NUM_QUEUES ||
      dl->pairs != NUM_CORES / 2 || dl->triples != NUM_CORES / 3) {
    return 0x52;
  }
  if (dl_cluster_boot_core(dl, CORE_ID, 0x80000000u) != DL_ERR_STATE) return 0x53;
  if (dl_cluster_boot_core(dl, CORE_ID, 0x10000000u) != DL_ERR_ARG) return 0x53;
  if (dl_cluster_boot_core(dl, NUM_CORES, 0x80000000u) != DL_ERR_ARG) return 0x53;
  if (dl_cluster_set_core_class(dl, NUM_CORES, 1) != DL_ERR_ARG) return 0x54;
  if (dl_cluster_set_core_class(dl, 0, NUM_CLASSES) != DL_ERR_ARG) return 0x54;
  if (dl_cluster_set_class_weight(dl, DL_URGENT_CLASS, 1) != DL_ERR_ARG) return 0x54;
  if (dl_cluster_set_arbiter(dl, 0x100, 0) != DL_ERR_ARG) return 0x54;
  if (dl_wq_config(dl, NUM_QUEUES, 1, 1, 1, 1) != DL_ERR_ARG) return 0x55;
  if (dl_wq_config(dl, 0, 1, 1, 1, 1u << NUM_CORES) != DL_ERR_ARG) return 0x55;
  if (dl_wq_push(dl, core_write64, PUSH_QUEUE, 0) != DL_ERR_ARG || write64_called) return 0x55;
  if (dl_cluster_fault_outputs(dl) != 0) return 0x56;
  if (dl_cluster_fault_overflow(dl) != 0) return 0x56;
  if (dl_cluster_fault_pop(dl, &entry) != 0) return 0x56;
  q = dl_wq_pop(dl, &desc);
  if (q != (int)PUSH_QUEUE) return 0x57;
  if ((uint32_t)(desc >> 32) != ((PUSH_TAG << 24) | (uint32_t)desc) || (uint32_t)desc == 0 ||
      (uint32_t)desc > NUM_CORES) {
    return 0x58;
  }
  if (dl_wq_occupancy(dl, PUSH_QUEUE) > NUM_CORES - 1) return 0x59;
  if (dl_wq_overflow(dl, PUSH_QUEUE) != 0) return 0x59;
  return 0;
}

static __attribute__((noinline)) int core0_steps(const dl_cluster_t *dl) {
  uint64_t desc;
  if (dl_cluster_set_core_class(dl, NUM_CORES - 1, 1) != DL_OK) return 0x5a;
  if (dl_cluster_set_class_weight(dl, 1, 3) != DL_OK) return 0x5a;
  if (dl_cluster_set_arbiter(dl, 5, 32) != DL_OK) return 0x5a;
  if (dl_wq_config(dl, OWN_QUEUE, 1, 1, 2, 1u) != DL_OK) return 0x5b;
  if (dl_wq_set_marks(dl, OWN_QUEUE, 1, 3, 0, 0) != DL_OK) return 0x5b;
  if (dl_wq_try_pop_queue(dl, OWN_QUEUE, &desc) != DL_ERR_EMPTY) return 0x5c;
  if (dl_wq_occupancy(dl, OWN_QUEUE) != 0) return 0x5c;
  if (dl_wq_overflow(dl, OWN_QUEUE) != 0) return 0x5c;
  return 0;
}

static __attribute__((noinline)) int unit_body(void) {
  dl_cluster_t dl;
  int rc;
  if (tb_unit_ref != 0) return 0;
  rc = common_steps(&dl);
  if (rc == 0 && CORE_ID == 0) rc = core0_steps(&dl);
  return rc;
}

__asm__(
    "  .text\n"
    "  .globl tb_unit_end\n"
    "tb_unit_end:\n");

int main(void) {
  int rc;
  rc = unit_body();
  if (rc != 0) return rc;
  return prog_main();
}
