/* top_event: one core's side of the top-level event-unit test (top_test_event). Built once per
   core with the macros of top_prog.S and NUM_CORES. main runs the unit part (tb_unit_begin ..
   tb_unit_end, left out of the Spike comparison, see top_unit.h), then the workload of
   top_prog.S, so that the environment's end-of-run checks apply.

   The unit part, in three phases (the host has set BAR_MASK[0] to every core, BAR_MASK[1] to
   every core but the last, the interrupt controller's priorities and enables, before boot):
   1. Barriers. BAR_ROUNDS rounds: a delay that differs per core and round, an amoadd of 1 to
      UNIT_COUNTER, a blocking arrive-and-wait at barrier 0 through the alias page (re-issued on
      the retry value), then the counter must lie in [(r + 1) N, (r + 2) N]. Cores 0 .. N-2 also
      pass barrier 1 four times; the last core reads BAR_WAIT[1] once, which it does not take
      part in: a precise load access fault (mcause 5, mtval the address).
   2. Events. The own EV_MASK (alias page) = lines 0..6; EV_ROUNDS rounds: trigger line r mod 7
      into the next core's buffer (EV_TRIGGER), blocking EV_WAIT (alias page), which must hold
      that line and nothing outside the mask, then barrier 0. The host triggers line 7 (masked)
      meanwhile. Then mask 0, EV_BUFFER read, EV_CLEAR of everything.
   3. Interrupts. Own threshold 0, own mtimecmp = mtime + 3000 + 500 * core (one timer
      interrupt; its handler sets mtimecmp to all ones), a software interrupt to the next core
      (its MSIP on the page), MSIE, MTIE, MEIE and MIE on, then WFI until the host's done flag.
      External interrupt handler: claim (alias page); on a line, raise the own threshold to the
      line's priority, re-enable MIE (nesting), spin HANDLER_SPIN iterations and, at depth 1,
      while the host's hold flag is set; MIE off, complete (alias page), threshold back.
      Software interrupt: own MSIP cleared. Results: claims, spurious claims (answer 0), sum of
      claimed line numbers + 1, software and timer interrupts, the deepest nesting, faults.
   With bit 0 of the host's flag word 2 set, phases 1 and 2 are left out (no blocking read).
   Exit codes: 0x11 .. 0x1f phase failures (below), 0x400 + mcause for an unexpected trap. */
#include <stdint.h>

#include "top_unit.h"

#ifndef NUM_CORES
#define NUM_CORES 6
#endif
#define BAR_ROUNDS   8
#define EV_ROUNDS    8
#define HANDLER_SPIN 150

/* results (words of UNIT_RES) */
#define RES_PHASE    0
#define RES_CLAIMS   1
#define RES_SPURIOUS 2
#define RES_LINE_SUM 3
#define RES_SW       4
#define RES_TIMER    5
#define RES_DEPTH    6
#define RES_FAULTS   7
#define RES_EVBUF    8
/* flags (words of UNIT_FLAGS) */
#define FLAG_DONE 0
#define FLAG_HOLD 1
#define FLAG_MODE 2 /* bit 0: phase 3 only (no barriers, no event waits) */

#define RES(i)  REG(UNIT_RES + 4 * (i))
#define FLAG(i) REG(UNIT_FLAGS + 4 * (i))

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

static uint32_t depth;
static uint32_t fault_addr;

UNIT_FN static void spin(uint32_t n) {
  for (uint32_t i = 0; i < n; i++) __asm__ volatile("nop");
}

UNIT_FN static uint32_t bar_wait(int b) {
  uint32_t v;
  do {
    v = REG(OWN_BAR_WAIT(b));
  } while (v == RETRY_VALUE);
  return v;
}

UNIT_FN static uint32_t ev_wait(void) {
  uint32_t v;
  do {
    v = REG(OWN_EV(EV_WAIT_OFF));
  } while (v == RETRY_VALUE);
  return v;
}

UNIT_FN static void external(void) {
  uint32_t claim;
  uint32_t line;
  uint32_t old_threshold;
  uint32_t epc;
  uint32_t status;
  claim = REG(OWN_IC(IC_CLAIM_OFF));
  if ((claim >> 31) == 0) {
    RES(RES_SPURIOUS)++;
    return;
  }
  line = claim & 63u;
  RES(RES_CLAIMS)++;
  RES(RES_LINE_SUM) += line + 1;
  old_threshold = REG(OWN_IC(IC_THRESHOLD_OFF));
  REG(OWN_IC(IC_THRESHOLD_OFF)) = REG(IC_PRIORITY(line)) & 7u;
  depth++;
  if (depth > RES(RES_DEPTH)) RES(RES_DEPTH) = depth;
  epc    = CSR_READ(mepc);
  status = CSR_READ(mstatus);
  CSR_SET(mstatus, MSTATUS_MIE);
  spin(HANDLER_SPIN);
  while ((depth == 1) && (FLAG(FLAG_HOLD) != 0)) spin(8);
  CSR_CLEAR(mstatus, MSTATUS_MIE);
  CSR_WRITE(mepc, epc);
  CSR_WRITE(mstatus, status);
  depth--;
  REG(OWN_IC(IC_CLAIM_OFF))     = line;
  REG(OWN_IC(IC_THRESHOLD_OFF)) = old_threshold;
}

__attribute__((interrupt("machine"), section(".text.unit"), aligned(4))) static void
unit_handler(void) {
  uint32_t cause;
  cause = CSR_READ(mcause);
  if ((cause >> 31) == 0) {
    uint32_t epc;
    uint16_t insn;
    /* the expected fault: a load from BAR_WAIT[1] by a non-participant */
    if ((cause != 5) || (CSR_READ(mtval) != fault_addr)) dl_exit(0x400 + (int)cause);
    RES(RES_FAULTS)++;
    epc  = CSR_READ(mepc);
    insn = *(volatile uint16_t *)(uintptr_t)epc;
    CSR_WRITE(mepc, epc + (((insn & 3u) == 3u) ? 4u : 2u));
    return;
  }
  switch (cause & 0xFFu) {
    case 3:
      REG(OWN_EV(MSIP_OFF)) = 0;
      RES(RES_SW)++;
      break;
    case 7:
      REG(OWN_EV(MTIMECMP_HI_OFF)) = 0xFFFFFFFFu;
      REG(OWN_EV(MTIMECMP_LO_OFF)) = 0xFFFFFFFFu;
      RES(RES_TIMER)++;
      break;
    case 11:
      external();
      break;
    default:
      dl_exit(0x500 + (int)(cause & 0xFFu));
  }
}

UNIT_FN static int phase_barriers(void) {
  uint32_t n = NUM_CORES;
  for (uint32_t r = 0; r < BAR_ROUNDS; r++) {
    uint32_t count;
    spin(((CORE_ID * 37u + r * 11u) & 63u) * 4u);
    __atomic_fetch_add((volatile uint32_t *)UNIT_COUNTER, 1u, __ATOMIC_SEQ_CST);
    if (bar_wait(0) != 0) return 0x11;
    count = REG(UNIT_COUNTER);
    if ((count < (r + 1) * n) || (count > (r + 2) * n)) return 0x12;
  }
  if (CORE_ID == NUM_CORES - 1) {
    fault_addr = OWN_BAR_WAIT(1);
    (void)REG(OWN_BAR_WAIT(1));
    if (RES(RES_FAULTS) != 1) return 0x13;
  } else {
    for (int r = 0; r < 4; r++) {
      spin(((CORE_ID * 13u + r * 29u) & 31u) * 4u);
      if (bar_wait(1) != 0) return 0x14;
    }
  }
  if (bar_wait(0) != 0) return 0x15;
  return 0;
}

UNIT_FN static int phase_events(void) {
  REG(OWN_EV(EV_MASK_OFF)) = 0x7Fu;
  if (bar_wait(0) != 0) return 0x16;
  for (uint32_t r = 0; r < EV_ROUNDS; r++) {
    uint32_t line = r % 7u;
    uint32_t v;
    REG(EV_TRIGGER) = (1u << line) | (1u << (16 + (CORE_ID + 1) % NUM_CORES));
    v = ev_wait();
    if ((v & (1u << line)) == 0) return 0x17;
    if ((v & ~0x7Fu) != 0) return 0x18;
    if (bar_wait(0) != 0) return 0x19;
  }
  REG(OWN_EV(EV_MASK_OFF)) = 0;
  RES(RES_EVBUF)           = REG(OWN_EV(EV_BUFFER_OFF));
  REG(OWN_EV(EV_CLEAR_OFF)) = 0xFFFFFFFFu;
  if (bar_wait(0) != 0) return 0x1b;
  return 0;
}

UNIT_FN static int phase_interrupts(void) {
  uint32_t lo;
  uint32_t hi;
  uint32_t cmp;
  REG(OWN_IC(IC_THRESHOLD_OFF)) = 0;
  do {
    hi = REG(MTIME_HI);
    lo = REG(MTIME_LO);
  } while (REG(MTIME_HI) != hi);
  cmp = lo + 3000u + 500u * CORE_ID;
  REG(OWN_EV(MTIMECMP_HI_OFF)) = 0xFFFFFFFFu;
  REG(OWN_EV(MTIMECMP_LO_OFF)) = cmp;
  REG(OWN_EV(MTIMECMP_HI_OFF)) = hi + (cmp < lo ? 1u : 0u);
  CSR_SET(mie, MIP_MSIP | MIP_MTIP | MIP_MEIP);
  CSR_SET(mstatus, MSTATUS_MIE);
  REG(EV_CORE((CORE_ID + 1) % NUM_CORES, MSIP_OFF)) = 1;
  RES(RES_PHASE) = 3;
  while (FLAG(FLAG_DONE) == 0) __asm__ volatile("wfi");
  CSR_CLEAR(mstatus, MSTATUS_MIE);
  CSR_CLEAR(mie, MIP_MSIP | MIP_MTIP | MIP_MEIP);
  if (depth != 0) return 0x1c;
  if (RES(RES_TIMER) != 1) return 0x1d;
  if (RES(RES_SW) == 0) return 0x1e;
  return 0;
}

UNIT_FN static int unit_body(void) {
  int rc;
  uint32_t saved_mtvec;
  if (tb_unit_ref != 0) return 0;
  for (int i = 0; i < 16; i++) RES(i) = 0;
  depth       = 0;
  saved_mtvec = CSR_READ(mtvec);
  CSR_WRITE(mtvec, (uint32_t)(uintptr_t)&unit_handler);
  RES(RES_PHASE) = 1;
  rc = 0;
  if ((FLAG(FLAG_MODE) & 1u) == 0) {
    rc = phase_barriers();
    if (rc == 0) {
      RES(RES_PHASE) = 2;
      rc = phase_events();
    }
  }
  if (rc == 0) rc = phase_interrupts();
  if (rc == 0) RES(RES_PHASE) = 4;
  CSR_WRITE(mtvec, saved_mtvec);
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
