/* top_unit.h: register addresses of the event unit, the interrupt controller and the work
   queues as a core sees them (Event unit and interrupt controller, Registers; Work-queue
   dispatcher, Registers; architecture, address map), and the helpers of the top-level programs
   that exercise them (top_event.c, top_wq.c).

   Spike has no device in the peripheral region, so everything that touches these registers runs
   inside the range tb_unit_begin .. tb_unit_end, which the test bench leaves out of the Spike
   comparison: the code of that range is in section .text.unit (functions marked UNIT_FN), in the
   order of the source (-fno-toplevel-reorder). The reference build (TOP_SPIKE_REF) has the same
   code and data; only the constant tb_unit_ref differs, and the range's entry returns at once
   when it is set. The range's entry returns 0 on success, so the registers that leave it are
   Spike's as long as the unit behaved.

   Results of a core: 16 words at UNIT_RES (region 7 of the scratchpad, past the shared word),
   read by the test bench through the slave port after the run. Flags from the test bench:
   UNIT_FLAGS (its words written by the host). */
#ifndef TOP_UNIT_H
#define TOP_UNIT_H

#include <stdint.h>

#include "dl_test.h"

#define REG(a) (*(volatile uint32_t *)(uintptr_t)(a))

#define RETRY_VALUE 0xFFFFFFFFu

/* pages (core view) */
#define EV_PAGE  (PERIPH_BASE + 0x3000)
#define IC_PAGE  (PERIPH_BASE + 0x4000)
#define WQ_PAGE  (PERIPH_BASE + 0x5000)
#define ALIAS_EV (PERIPH_BASE + 0xF000)
#define ALIAS_WQ (PERIPH_BASE + 0xF400)
#define ALIAS_IC (PERIPH_BASE + 0xF800)

/* event page */
#define EV_INFO          (EV_PAGE + 0x000)
#define EV_TRIGGER       (EV_PAGE + 0x004)
#define MTIME_LO         (EV_PAGE + 0x010)
#define MTIME_HI         (EV_PAGE + 0x014)
#define BAR_MASK(b)      (EV_PAGE + 0x100 + 0x10 * (b))
#define BAR_ARRIVED(b)   (EV_PAGE + 0x104 + 0x10 * (b))
#define BAR_WAIT(b)      (EV_PAGE + 0x108 + 0x10 * (b))
#define EV_CORE(c, o)    (EV_PAGE + 0x200 + 0x20 * (c) + (o))
#define EV_MASK_OFF      0x00
#define EV_BUFFER_OFF    0x04
#define EV_CLEAR_OFF     0x08
#define EV_WAIT_OFF      0x0C
#define MSIP_OFF         0x10
#define MTIMECMP_LO_OFF  0x14
#define MTIMECMP_HI_OFF  0x18
/* alias event window: own block at 0x000, barriers as on the page */
#define OWN_EV(o)        (ALIAS_EV + (o))
#define OWN_BAR_WAIT(b)  (ALIAS_EV + 0x108 + 0x10 * (b))

/* interrupt controller */
#define IC_PENDING_LO    (IC_PAGE + 0x080)
#define IC_CLAIMED_LO    (IC_PAGE + 0x088)
#define IC_PRIORITY(l)   (IC_PAGE + 0x100 + 4 * (l))
#define IC_TARGET(t, o)  (IC_PAGE + 0x200 + 0x20 * (t) + (o))
#define IC_ENABLE_LO_OFF 0x00
#define IC_ENABLE_HI_OFF 0x04
#define IC_THRESHOLD_OFF 0x08
#define IC_CLAIM_OFF     0x0C
#define IC_TOP_OFF       0x10
#define OWN_IC(o)        (ALIAS_IC + (o))

/* work queues: own pop block through the alias page */
#define WQ_QCFG(q)       (WQ_PAGE + 0x100 + 0x20 * (q))
#define WQ_QSTATUS(q)    (WQ_PAGE + 0x108 + 0x20 * (q))
#define WQ_POP_BLOCK(c)  (WQ_PAGE + 0x400 + 0x80 * (c))
#define OWN_POP          (ALIAS_WQ + 0x00)
#define OWN_TRYPOP       (ALIAS_WQ + 0x04)
#define OWN_POP_HI       (ALIAS_WQ + 0x08)
#define OWN_POP_STATUS   (ALIAS_WQ + 0x0C)
#define OWN_QPOP(q)      (ALIAS_WQ + 0x20 + 4 * (q))
#define OWN_QTRYPOP(q)   (ALIAS_WQ + 0x40 + 4 * (q))
#define POP_RESULT(s)    ((s) & 7u)
#define POP_QUEUE(s)     (((s) >> 8) & 7u)
#define POP_DESC         1u
#define POP_EMPTY        2u
#define POP_RETRY        3u
#define POP_ERROR        4u

/* results and flags (region 7 of the scratchpad, past the shared word) */
#define UNIT_RES         (SPM_SHARED + 0x40 + 0x40 * CORE_ID)
#define UNIT_FLAGS       (SPM_SHARED + 0x20)
#define UNIT_COUNTER     (SPM_SHARED + 0x10)

#define UNIT_FN __attribute__((section(".text.unit"), noinline))

#define CSR_READ(name)                                   \
  ({                                                     \
    uint32_t v_;                                         \
    __asm__ volatile("csrr %0, " #name : "=r"(v_));      \
    v_;                                                  \
  })
#define CSR_WRITE(name, v) __asm__ volatile("csrw " #name ", %0" ::"r"(v))
#define CSR_SET(name, v)   __asm__ volatile("csrs " #name ", %0" ::"r"(v))
#define CSR_CLEAR(name, v) __asm__ volatile("csrc " #name ", %0" ::"r"(v))

#endif
