/* top_periph_write: one core's writes to peripheral registers through the core view (top-level
   test top_test_periph_write). Built once per core with the macros of top_prog.S and
   NUM_CORES. main runs the unit part (tb_unit_begin .. tb_unit_end, left out of the Spike
   comparison, see top_unit.h), then the workload of top_prog.S.

   Every core writes registers that no other core writes, with word, halfword and byte stores,
   and reads each back (expected values from the registers document, typed here):
     cluster control  BOOT_ADDR[core] (RW, 32 bits), a write to CONFIG0 (RO: ignored);
     core 0 also      ARB_CTRL (RW [15:0]), CLASS_WEIGHT, AXQOS_MAP (RW 32 bits), L1_INVAL
                      (WO: reads 0);
     redundancy unit  SP[core] (per-ID stack-pointer register, RW 32 bits);
     recovery unit    core 1: POLICY (RW [0]), IRQ_ENABLE (RW [1:0]);
     fabric page      core 2: AGE_LIMIT (RW [15:0]);
     alias page       its own EV_MASK, MTIMECMP_LO/HI, MSIP (set and cleared; mie is 0),
                      IC_ENABLE_LO/HI, IC_THRESHOLD (RW [2:0]), a complete of a line not in
                      service (ignored); each also read back through its own block of pages
                      0x3 and 0x4, and one value written through the page and read through
                      the alias page.
   The final values stay in the registers: the test bench applies every committed store of
   the cores to the cluster model and reads every register through the slave port at the end.
   Exit codes 0x41 .. 0x4f (the failing check). */
#include <stdint.h>

#include "top_unit.h"

#ifndef NUM_CORES
#define NUM_CORES 6
#endif

#define CTRL_PAGE   (PERIPH_BASE + 0x0000)
#define HMR_PAGE    (PERIPH_BASE + 0x1000)
#define REC_PAGE    (PERIPH_BASE + 0x2000)
#define FAB_PAGE    (PERIPH_BASE + 0x7000)
#define CTRL_CONFIG0      (CTRL_PAGE + 0x008)
#define CTRL_L1_INVAL     (CTRL_PAGE + 0x014)
#define CTRL_ARB_CTRL     (CTRL_PAGE + 0x01C)
#define CTRL_CLASS_WEIGHT (CTRL_PAGE + 0x020)
#define CTRL_AXQOS_MAP    (CTRL_PAGE + 0x028)
#define CTRL_BOOT_ADDR(c) (CTRL_PAGE + 0x040 + 4 * (c))
#define HMR_SP(c)         (HMR_PAGE + 0x080 + 4 * (c))
#define REC_POLICY        (REC_PAGE + 0x008)
#define REC_IRQ_ENABLE    (REC_PAGE + 0x00C)
#define FAB_AGE_LIMIT     (FAB_PAGE + 0x008)

#define REG8(a)  (*(volatile uint8_t *)(uintptr_t)(a))
#define REG16(a) (*(volatile uint16_t *)(uintptr_t)(a))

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

/* A word, then a halfword into its upper half and a byte into its byte 1; the register
   must read back what the three writes leave, within mask. 0 on success. */
UNIT_FN static int rw_word(uint32_t addr, uint32_t value, uint32_t mask) {
  uint32_t want;
  REG(addr) = value;
  if ((REG(addr) & mask) != (value & mask)) return 1;
  REG16(addr + 2) = (uint16_t)(value >> 3);
  REG8(addr + 1)  = (uint8_t)(value >> 11);
  want = (value & 0x0000FFFFu) | ((value >> 3) << 16);
  want = (want & ~0x0000FF00u) | (((value >> 11) & 0xFFu) << 8);
  if ((REG(addr) & mask) != (want & mask)) return 2;
  return 0;
}

UNIT_FN static int ctrl_writes(void) {
  uint32_t c0 = REG(CTRL_CONFIG0);
  REG(CTRL_CONFIG0) = ~c0;
  if (REG(CTRL_CONFIG0) != c0) return 0x41;
  if (rw_word(CTRL_BOOT_ADDR(CORE_ID), 0x80001230u + 0x01010100u * CORE_ID, ~0u)) return 0x42;
  if (CORE_ID == 0) {
    /* urgent-grant limit 3, aging 40; weights 2, 3, 5 (class 0 byte kept as written) */
    if (rw_word(CTRL_ARB_CTRL, 0x5a5a2803u, 0xFFFFu)) return 0x43;
    REG(CTRL_ARB_CTRL) = 0x00002803u;
    if (REG(CTRL_ARB_CTRL) != 0x00002803u) return 0x43;
    REG(CTRL_CLASS_WEIGHT) = 0x05030201u;
    REG8(CTRL_CLASS_WEIGHT + 1) = 0x02;
    if (REG(CTRL_CLASS_WEIGHT) != 0x05030201u) return 0x44;
    REG16(CTRL_AXQOS_MAP) = 0x5554;
    if (REG(CTRL_AXQOS_MAP) != 0x55555554u) return 0x45;
    REG(CTRL_L1_INVAL) = 1;
    if (REG(CTRL_L1_INVAL) != 0) return 0x46;
  }
  return 0;
}

UNIT_FN static int other_pages(void) {
  if (rw_word(HMR_SP(CORE_ID), 0x10000ff0u - 0x100u * CORE_ID, ~0u)) return 0x47;
  if (CORE_ID == 1) {
    REG(REC_POLICY) = 0xFFFFFFFFu;
    if (REG(REC_POLICY) != 1u) return 0x48;
    REG8(REC_IRQ_ENABLE) = 0x02;
    if (REG(REC_IRQ_ENABLE) != 2u) return 0x48;
  }
  if (CORE_ID == 2) {
    if (rw_word(FAB_AGE_LIMIT, 0x12340077u, 0xFFFFu)) return 0x49;
  }
  return 0;
}

/* The alias page's own blocks, and the same registers through the pages. */
UNIT_FN static int alias_writes(void) {
  const uint32_t line_lo = 1u << (2 + CORE_ID);
  if (rw_word(OWN_EV(EV_MASK_OFF), 0x00a50f00u | (1u << CORE_ID), ~0u)) return 0x4a;
  if (REG(EV_CORE(CORE_ID, EV_MASK_OFF)) != REG(OWN_EV(EV_MASK_OFF))) return 0x4a;
  REG(OWN_EV(MTIMECMP_HI_OFF)) = 0x7fff0000u + CORE_ID;
  REG16(OWN_EV(MTIMECMP_LO_OFF)) = 0x1234;
  if (REG(EV_CORE(CORE_ID, MTIMECMP_HI_OFF)) != 0x7fff0000u + CORE_ID) return 0x4b;
  if (REG(OWN_EV(MTIMECMP_LO_OFF)) != 0xFFFF1234u) return 0x4b;
  REG(OWN_EV(MSIP_OFF)) = 1;
  if (REG(EV_CORE(CORE_ID, MSIP_OFF)) != 1u) return 0x4c;
  REG8(OWN_EV(MSIP_OFF)) = 0;
  if (REG(OWN_EV(MSIP_OFF)) != 0u) return 0x4c;
  REG(OWN_IC(IC_ENABLE_LO_OFF)) = line_lo;
  REG(IC_TARGET(CORE_ID, IC_ENABLE_HI_OFF)) = 0x80000000u >> CORE_ID;
  if (REG(IC_TARGET(CORE_ID, IC_ENABLE_LO_OFF)) != line_lo) return 0x4d;
  if (REG(OWN_IC(IC_ENABLE_HI_OFF)) != 0x80000000u >> CORE_ID) return 0x4d;
  REG(OWN_IC(IC_THRESHOLD_OFF)) = 0xFFFFFFF0u | (3 + CORE_ID % 4);
  if (REG(IC_TARGET(CORE_ID, IC_THRESHOLD_OFF)) != (3u + CORE_ID % 4u)) return 0x4e;
  /* a complete of a line that is not in service changes nothing */
  REG(OWN_IC(IC_CLAIM_OFF)) = 2 + CORE_ID;
  if (REG(OWN_IC(IC_ENABLE_LO_OFF)) != line_lo) return 0x4f;
  return 0;
}

UNIT_FN static int unit_body(void) {
  int rc;
  if (tb_unit_ref != 0) return 0;
  rc = ctrl_writes();
  if (rc == 0) rc = other_pages();
  if (rc == 0) rc = alias_writes();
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
