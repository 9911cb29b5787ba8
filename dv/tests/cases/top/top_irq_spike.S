# top_irq_spike: machine software, timer and external interrupts taken by an independent core at
# instructions that the program fixes, so that the core and Spike take each one at the same
# instruction and the Spike comparison covers the interrupt entry, the handler and the return.
# Built once per core with the macros of top_prog.S; ends with top_prog.S's workload.
#
# Method. Every interrupt is raised by the program itself while it cannot be taken, then waited
# for, then allowed by one instruction:
#   1. with mstatus.MIE = 0 the program sets the interrupt's bit in mie and raises the source
#      (software: its own MSIP; timer: its own MTIMECMP written 0, a time in the past;
#      external: its line enabled in its own interrupt-controller target);
#   2. form W: wfi (returns once the interrupt is pending and enabled in mie, whatever MIE),
#      then csrsi mstatus, MIE: the interrupt is taken before the next instruction;
#      form D: MIE set first with the mie bit clear, the source raised, a delay loop of a fixed
#      count (far longer than the source's latency in the cluster), then csrs mie: taken
#      before the next instruction.
# The handler (compared with Spike) reads mcause and mepc, checks them, clears the source,
# clears the interrupt's mie bit (so that a source that falls a few cycles late cannot enter
# again), counts, logs mepc in the scratchpad and returns with mret.
# Spike has no device of the cluster, so every access to a source is in the device routines
# (tb_unit_begin .. tb_unit_end, left out of the comparison; fixed slots, the same size in both
# builds). The reference build (TOP_SPIKE_REF) reaches Spike's own devices there (the platform
# of top_irq_spike.dts: CLINT MSIP and MTIMECMP, a PLIC and a UART whose transmit-empty
# interrupt is source 1 of the PLIC); the core build reaches the event unit through the alias
# page and the interrupt controller's line 8 + CORE_ID, which the test bench holds high from
# before boot. The routines leave t0 .. t2 at 0 and return 0 in a0 when the source behaved (the
# external routine checks the claim: line 8 + CORE_ID with bit 31 in the cluster, source 1 in
# Spike).
# Log: mepc of every interrupt at SPM_OWN + 0x188 + 4 n (top_prog.S uses up to 0x184; the
# stack is above 0x1c0 at board-mgmt).
# Exit codes: 0x31 wrong mcause, 0x32 wrong mepc, 0x33 wrong count, 0x34 a device routine
# failed, or top_prog.S's.
#include "dl_test.h"

#define main prog_main
#include "top_prog.S"
#undef main

#define IRQ_LINE   (8 + CORE_ID)
#define LOG_BASE   (SPM_OWN + 0x188)
#define DELAY_N    200
#define CAUSE_SW   0x80000003
#define CAUSE_TM   0x80000007
#define CAUSE_EXT  0x8000000b

#ifdef TOP_SPIKE_REF
#define DEV_MSIP      0x02000000
#define DEV_MTCMP_LO  0x02004000
#define DEV_MTCMP_HI  0x02004004
#define DEV_PRIORITY  0x0c000004
#define DEV_ENABLE    0x0c002000
#define DEV_THRESHOLD 0x0c200000
#define DEV_CLAIM     0x0c200004
#define DEV_UART_IER  0x30000001
#define EXT_SOURCE    1
#define EXT_ENABLE    (1 << EXT_SOURCE)
#define EXT_CLAIMED   EXT_SOURCE
#else
#define DEV_MSIP      (PERIPH_BASE + 0xF010)
#define DEV_MTCMP_LO  (PERIPH_BASE + 0xF014)
#define DEV_MTCMP_HI  (PERIPH_BASE + 0xF018)
#define DEV_PRIORITY  (PERIPH_BASE + 0x4100 + 4 * IRQ_LINE)
#define DEV_ENABLE    (PERIPH_BASE + 0xF800)
#define DEV_THRESHOLD (PERIPH_BASE + 0xF808)
#define DEV_CLAIM     (PERIPH_BASE + 0xF80C)
#define EXT_SOURCE    IRQ_LINE
#define EXT_ENABLE    (1 << IRQ_LINE)
#define EXT_CLAIMED   (0x80000000 | IRQ_LINE)
#endif

# An address into t0 with a fixed length (lui and addi), whatever the value.
#define ADDR(r, a) lui r, %hi(a); addi r, r, %lo(a)

# W form: interrupt of mie bit `bit`, raised by `raise`, expected cause `cause`.
#define ROUND_W(raise, bit, cause)  \
  li s9, cause;                     \
  li t3, bit;                       \
  csrs mie, t3;                     \
  call raise;                       \
  bnez a0, dev_fail;                \
  addi s10, s10, 1;                 \
  wfi;                              \
  csrsi mstatus, MSTATUS_MIE;       \
  addi s11, s11, 1;                 \
  csrci mstatus, MSTATUS_MIE;       \
  bne s10, s8, count_fail

# D form: MIE set first, the source raised, a fixed delay, then the mie bit.
#define ROUND_D(raise, bit, cause)  \
  li s9, cause;                     \
  csrsi mstatus, MSTATUS_MIE;       \
  call raise;                       \
  bnez a0, dev_fail;                \
  addi s10, s10, 1;                 \
  li t3, DELAY_N;                   \
99:                                 \
  addi t3, t3, -1;                  \
  bnez t3, 99b;                     \
  li t3, bit;                       \
  csrs mie, t3;                     \
  addi s11, s11, 1;                 \
  csrci mstatus, MSTATUS_MIE;       \
  bne s10, s8, count_fail

  .section .text, "ax"
  .option push
  .option norvc
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  csrci mstatus, MSTATUS_MIE
  csrw mie, zero
  la t0, irq_handler
  csrw mtvec, t0
  call tb_irq_init
  bnez a0, dev_fail
  li s8, 0
  li s10, 0
  li s11, 0
  ROUND_W(tb_irq_sw_raise, MIP_MSIP, CAUSE_SW)
  ROUND_W(tb_irq_tm_raise, MIP_MTIP, CAUSE_TM)
  ROUND_W(tb_irq_ext_raise, MIP_MEIP, CAUSE_EXT)
  ROUND_D(tb_irq_sw_raise, MIP_MSIP, CAUSE_SW)
  ROUND_D(tb_irq_tm_raise, MIP_MTIP, CAUSE_TM)
  ROUND_D(tb_irq_ext_raise, MIP_MEIP, CAUSE_EXT)
  ROUND_W(tb_irq_ext_raise, MIP_MEIP, CAUSE_EXT)
  ROUND_W(tb_irq_sw_raise, MIP_MSIP, CAUSE_SW)
  ROUND_D(tb_irq_tm_raise, MIP_MTIP, CAUSE_TM)
  CHECK(s11, 9, 0x33)
  CHECK(s8, 9, 0x33)
  csrw mie, zero
  la t0, dl_trap_default
  csrw mtvec, t0
  call prog_main
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

dev_fail:
  FAIL(0x34)
count_fail:
  FAIL(0x33)

# The handler: mcause against s9, mepc against the instruction after the enabling one (the
# counting addi of the round, checked by its encoding, addi s11, s11, 1, read as two
# halfwords), the source cleared, the mie bit cleared, s8 counted, mepc logged.
  .balign 4
irq_handler:
  addi sp, sp, -16
  sw ra, 12(sp)
  sw t3, 8(sp)
  csrr t3, mcause
  bne t3, s9, 1f
  csrr t4, mepc
  lhu t3, 0(t4)
  lhu t4, 2(t4)
  slli t4, t4, 16
  or t3, t3, t4
  li t4, 0x001d8d93
  bne t3, t4, 2f
  li t3, CAUSE_SW
  beq s9, t3, 3f
  li t3, CAUSE_TM
  beq s9, t3, 4f
  call tb_irq_ext_done
  li t3, MIP_MEIP
  j 5f
3:
  call tb_irq_sw_clear
  li t3, MIP_MSIP
  j 5f
4:
  call tb_irq_tm_clear
  li t3, MIP_MTIP
5:
  bnez a0, dev_fail
  csrc mie, t3
  csrr t3, mepc
  slli t4, s8, 2
  li t5, LOG_BASE
  add t4, t4, t5
  sw t3, 0(t4)
  addi s8, s8, 1
  li t4, 0
  li t5, 0
  lw t3, 8(sp)
  lw ra, 12(sp)
  addi sp, sp, 16
  mret
1:
  FAIL(0x31)
2:
  FAIL(0x32)

# Device routines: one 64-byte slot each, so that both builds have the same layout.
  .section .text.unit, "ax"
  .balign 64
  .globl tb_unit_begin
tb_unit_begin:
  .globl tb_irq_init
tb_irq_init:
  ADDR(t0, DEV_MTCMP_LO)
  li t1, -1
  sw t1, 0(t0)
  ADDR(t0, DEV_MTCMP_HI)
  sw t1, 0(t0)
  ADDR(t0, DEV_MSIP)
  sw zero, 0(t0)
  ADDR(t0, DEV_ENABLE)
  sw zero, 0(t0)
  ADDR(t0, DEV_THRESHOLD)
  sw zero, 0(t0)
  ADDR(t0, DEV_PRIORITY)
  li t1, 1
  sw t1, 0(t0)
#ifdef TOP_SPIKE_REF
  ADDR(t0, DEV_UART_IER)
  sb zero, 0(t0)
#endif
  j tb_irq_ret
  .org tb_unit_begin + 0x80

  .globl tb_irq_sw_raise
tb_irq_sw_raise:
  ADDR(t0, DEV_MSIP)
  li t1, 1
  sw t1, 0(t0)
  j tb_irq_ret
  .org tb_unit_begin + 0xc0

  .globl tb_irq_sw_clear
tb_irq_sw_clear:
  ADDR(t0, DEV_MSIP)
  sw zero, 0(t0)
  j tb_irq_ret
  .org tb_unit_begin + 0x100

  .globl tb_irq_tm_raise
tb_irq_tm_raise:
  ADDR(t0, DEV_MTCMP_HI)
  sw zero, 0(t0)
  ADDR(t0, DEV_MTCMP_LO)
  sw zero, 0(t0)
  j tb_irq_ret
  .org tb_unit_begin + 0x140

  .globl tb_irq_tm_clear
tb_irq_tm_clear:
  li t1, -1
  ADDR(t0, DEV_MTCMP_LO)
  sw t1, 0(t0)
  ADDR(t0, DEV_MTCMP_HI)
  sw t1, 0(t0)
  j tb_irq_ret
  .org tb_unit_begin + 0x180

  .globl tb_irq_ext_raise
tb_irq_ext_raise:
  ADDR(t0, DEV_ENABLE)
  li t1, EXT_ENABLE
  sw t1, 0(t0)
#ifdef TOP_SPIKE_REF
  ADDR(t0, DEV_UART_IER)
  li t1, 2
  sb t1, 0(t0)
#endif
  j tb_irq_ret
  .org tb_unit_begin + 0x1c0

# Claim (checked), complete, then the target's enable cleared; the cluster's line stays high, so
# it is pending again after the complete and interrupts again once enabled.
  .globl tb_irq_ext_done
tb_irq_ext_done:
  ADDR(t0, DEV_CLAIM)
  lw t2, 0(t0)
#ifdef TOP_SPIKE_REF
  ADDR(t1, DEV_UART_IER)
  sb zero, 0(t1)
#endif
  li t1, EXT_SOURCE
  sw t1, 0(t0)
  ADDR(t0, DEV_ENABLE)
  sw zero, 0(t0)
  li t1, EXT_CLAIMED
  li a0, 1
  bne t2, t1, tb_irq_out
  j tb_irq_ret
  .org tb_unit_begin + 0x200

tb_irq_ret:
  li a0, 0
tb_irq_out:
  li t0, 0
  li t1, 0
  li t2, 0
  ret
  .org tb_unit_begin + 0x240
  .globl tb_unit_end
tb_unit_end:
  .option pop
