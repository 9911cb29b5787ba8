# top_sl_switch: a mission-critical section entered and left at run time by the split-lock
# routines of sw/ (boot.S, split_lock.S), linked with them instead of the test start code.
# Built once per core with CORE_ID, SPM_OWN (the core's region), SPM_REGION (region bytes) and
# SL_TRIPLE (1: triple 0, 0: pair 0); SL_BARRIER adds the barrier and DMA case.
# Core 0, the group's main core: waits until every helper has its helper interrupt enabled (its
# ready word; with SL_BARRIER also the test bench's go word), calls dl_split_enter on its mode
# register (tb_sl_enter), runs the critical section as the group (tb_sl_critical: a sum that it
# checks), calls dl_split_exit (tb_sl_exit), sets its exited word and waits for every other core's
# done word. Every other core runs its own thread (tb_sl_thread_begin .. tb_sl_thread_end, the
# loop from tb_sl_thread on): s2 .. s11 hold constants of its own, s1 a running sum, until the
# exited word is set and at least SL_MIN_ITERS iterations ran; it then checks s2 .. s11, which a
# helper's state save and reload must keep. With SL_BARRIER every other core first waits at
# barrier 0 (BAR_WAIT, blocking; the test bench makes every core a participant) with a 64-byte
# buffer on its stack that the DMA fills while it sleeps; a helper's helper interrupt withdraws
# its wait (retry value) and the thread re-issues it after the reload; core 0 arrives after the
# exit; every other core then waits for its DMA word and checks its buffer against the DMA's
# source pattern for it. Every core ends through tohost: 1 pass, or a failure code (2 the
# critical section's sum, 3 a kept register, 4 the DMA buffer, 5 the entry was refused, 6 a
# barrier error); a thread sets its done word on a failure too.
# Words of a core's region, from +0x100 (the test bench zeroes them before the cores start):
# +0x00 ready, +0x04 done, +0x08 exited (core 0), +0x0C the thread's sum, +0x10 the buffer's
# address, +0x14 go and +0x18 the DMA into the buffer has ended (both written by the test bench).
#include "dl_cluster_regs.h"
#include "top_sl_kept.h"

  .option arch, +zicsr

#ifndef SL_TRIPLE
#define SL_TRIPLE 1
#endif
#ifndef SL_MIN_ITERS
#define SL_MIN_ITERS 200
#endif
#if SL_TRIPLE
#define SL_MODE_REG (DL_CORE_HMR_BASE + DL_HMR_TRIPLE_MODE(0))
#else
#define SL_MODE_REG (DL_CORE_HMR_BASE + DL_HMR_PAIR_MODE(0))
#endif
#define SL_CORE0 (DL_CORE_SPM_BASE + 0x100)
#define SL_MINE (SPM_OWN + 0x100)
#define OFF_READY 0x00
#define OFF_DONE 0x04
#define OFF_EXITED 0x08
#define OFF_SUM 0x0C
#define OFF_BUF 0x10
#define OFF_GO 0x14
#define OFF_DMA 0x18
#define BAR_WAIT0 (DL_CORE_PERIPH_BASE + 0x3000 + 0x108)
#define SL_RETRY (-1)

  .section .text.init, "ax"
  .globl _sl_reset
_sl_reset:
  j _start

  .section .text, "ax"
  .globl main
  .globl tb_sl_enter
  .globl tb_sl_critical
  .globl tb_sl_exit
  .globl tb_sl_thread_begin
  .globl tb_sl_thread
  .globl tb_sl_thread_end
main:
  li t0, CORE_ID
  bnez t0, thread
  addi sp, sp, -16
  sw ra, 12(sp)
  # wait for every other core's ready word
  li t1, 1
1:
  li t0, SL_CORE0
  li t2, SPM_REGION
  mul t2, t2, t1
  add t0, t0, t2
2:
  lw t2, OFF_READY(t0)
  beqz t2, 2b
  addi t1, t1, 1
  li t2, NUM_CORES
  blt t1, t2, 1b
#ifdef SL_BARRIER
  li t0, SL_MINE
3:
  lw t2, OFF_GO(t0)
  beqz t2, 3b
#endif
  li a0, SL_MODE_REG
tb_sl_enter:
  call dl_split_enter
  bnez a0, enter_refused
tb_sl_critical:
  li t0, 0
  li t1, 64
4:
  add t0, t0, t1
  addi t1, t1, -1
  bnez t1, 4b
  li t1, 2080
  bne t0, t1, sum_fail
  li t1, SL_MINE
  sw t0, OFF_SUM(t1)
  li a0, SL_MODE_REG
tb_sl_exit:
  call dl_split_exit
  li t0, SL_MINE
  li t1, 1
  sw t1, OFF_EXITED(t0)
#ifdef SL_BARRIER
  li t0, BAR_WAIT0
5:
  lw t1, 0(t0)
  li t2, SL_RETRY
  beq t1, t2, 5b
  bnez t1, barrier_fail
#endif
  # wait for every other core's done word
  li t1, 1
6:
  li t0, SL_CORE0
  li t2, SPM_REGION
  mul t2, t2, t1
  add t0, t0, t2
7:
  lw t2, OFF_DONE(t0)
  beqz t2, 7b
  addi t1, t1, 1
  li t2, NUM_CORES
  blt t1, t2, 6b
  li a0, 1
  j finish

enter_refused:
  li a0, 5
  j finish
sum_fail:
  li a0, 2
  j finish
barrier_fail:
  li a0, 6
  j finish

  # The thread of every other core.
thread:
  addi sp, sp, -16
  sw ra, 12(sp)
  SL_KEPT_SET
  li s0, 0
  li s1, 0
  # the helper interrupt on, then ready
  li t0, 1 << DL_IRQ_PLAT_HELPER
  csrs mie, t0
  csrsi mstatus, 8
#ifdef SL_BARRIER
  addi sp, sp, -64
  li t0, SL_MINE
  sw sp, OFF_BUF(t0)
#endif
  li t0, SL_MINE
  li t1, 1
  sw t1, OFF_READY(t0)
  # from here on the thread may take its helper interrupt and resume after the reload
tb_sl_thread_begin:
#ifdef SL_BARRIER
  li t0, BAR_WAIT0
8:
  lw t1, 0(t0)
  li t2, SL_RETRY
  beq t1, t2, 8b
  bnez t1, thread_barrier_fail
#endif
tb_sl_thread:
  xor t0, s1, s0
  add s1, s1, t0
  addi s0, s0, 1
  li t1, SL_CORE0
  lw t1, OFF_EXITED(t1)
  beqz t1, tb_sl_thread
  li t1, SL_MIN_ITERS
  blt s0, t1, tb_sl_thread
tb_sl_thread_end:
  SL_KEPT_CHECK kept_fail
#ifdef SL_BARRIER
  # once the test bench has seen every DMA descriptor into this buffer end (its DMA word), the
  # DMA's pattern: word i = 0xB000_0000 + CORE_ID << 16 + i
  li t0, SL_MINE
10:
  lw t1, OFF_DMA(t0)
  beqz t1, 10b
  li t1, 0
9:
  sh2add t0, t1, sp
  lw t0, 0(t0)
  li t2, 0xB0000000 + (CORE_ID << 16)
  add t2, t2, t1
  bne t0, t2, buffer_fail
  addi t1, t1, 1
  li t2, 16
  blt t1, t2, 9b
  addi sp, sp, 64
#endif
  li t0, SL_MINE
  sw s1, OFF_SUM(t0)
  li t1, 1
  sw t1, OFF_DONE(t0)
  li a0, 1
  j finish
  # the thread's failures: the buffer leaves the stack before finish returns through it, and
  # the done word is set all the same, so that core 0 ends and the exit value names the failure
kept_fail:
  li a0, 3
  j thread_fail
buffer_fail:
  li a0, 4
  j thread_fail
thread_barrier_fail:
  li a0, 6
thread_fail:
#ifdef SL_BARRIER
  addi sp, sp, 64
#endif
  li t0, SL_MINE
  li t1, 1
  sw t1, OFF_DONE(t0)
  j finish

finish:
  la t0, tohost
  sw a0, 0(t0)
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

  .section .data
  .balign 8
  .globl tohost
tohost:
  .word 0
  .word 0
