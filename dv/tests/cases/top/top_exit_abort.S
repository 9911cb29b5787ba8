# top_exit_abort: a split-lock entry of triple 0 that the host aborts (redundancy unit document,
# Mode requests case 6, Split-lock, Abort), linked with sw/boot.S and sw/split_lock.S instead of
# the test start code. Built once per core with CORE_ID, SPM_OWN (the core's region), SPM_REGION
# (region bytes); only the triple's cores 0, 2 and 4 are started.
# Core 0, the main core: waits for the ready words of cores 2 and 4, enables its software
# interrupt (mie.MSIE, mstatus.MIE stays 0: a pending one only ends a WFI) and calls
# dl_split_enter on TRIPLE_MODE[0] (tb_ab_enter). Returned 0 (the group formed: the host's EN = 0
# came too late) it runs the section (tb_ab_critical: a sum that it checks) and calls
# dl_split_exit; returned 1 (aborted; or the group formed and its pending exit was applied at the
# lock's release, so that the group read the mode register independent) it goes on alone. An
# aborted entry leaves the main core asleep in dl_split_enter's WFI: the test bench ends that
# sleep with the main core's MSIP, which the main core writes 0 again. It stores the outcome
# (+0x1C: 1 entered, 2 returned 1), sets its exited word and waits for the done words of cores 2
# and 4. Cores 2 and 4 run a thread (tb_ab_thread_begin .. tb_ab_thread_end): s2 .. s11 hold
# constants of their own, s1 a running sum, until core 0's exited word is set and at least
# AB_MIN_ITERS iterations ran; then they check s2 .. s11, which a helper's save, its clear as a
# returning core and its reload must keep. Every core ends through tohost: 1 pass, or a failure
# code (2 the section's sum, 3 a kept register).
# Words of a core's region, from +0x100 (the test bench zeroes them before the cores start):
# +0x00 ready, +0x04 done, +0x08 exited (core 0), +0x0C the thread's sum, +0x1C the outcome.
#include "dl_cluster_regs.h"
#include "top_sl_kept.h"

  .option arch, +zicsr

#ifndef AB_MIN_ITERS
#define AB_MIN_ITERS 20
#endif
#define AB_MODE_REG (DL_CORE_HMR_BASE + DL_HMR_TRIPLE_MODE(0))
#define AB_MSIP0 (DL_CORE_EVENT_BASE + 0x200 + DL_EV_MSIP_OFF)
#define AB_CORE0 (DL_CORE_SPM_BASE + 0x100)
#define AB_MINE (SPM_OWN + 0x100)
#define OFF_READY 0x00
#define OFF_DONE 0x04
#define OFF_EXITED 0x08
#define OFF_SUM 0x0C
#define OFF_OUTCOME 0x1C
#define AB_HELPER1 (NUM_CORES / 3)
#define AB_HELPER2 (2 * (NUM_CORES / 3))

  .section .text.init, "ax"
  .globl _ab_reset
_ab_reset:
  j _start

  .section .text, "ax"
  .globl main
  .globl tb_ab_enter
  .globl tb_ab_critical
  .globl tb_ab_exit
  .globl tb_ab_thread_begin
  .globl tb_ab_thread_end
main:
  li t0, CORE_ID
  bnez t0, thread
  addi sp, sp, -16
  sw ra, 12(sp)
  # the helpers' ready words
  li t0, AB_CORE0 + AB_HELPER1 * SPM_REGION
1:
  lw t1, OFF_READY(t0)
  beqz t1, 1b
  li t0, AB_CORE0 + AB_HELPER2 * SPM_REGION
2:
  lw t1, OFF_READY(t0)
  beqz t1, 2b
  li t0, 1 << 3
  csrs mie, t0
  li a0, AB_MODE_REG
tb_ab_enter:
  call dl_split_enter
  li s1, 2
  bnez a0, 5f
tb_ab_critical:
  li t0, 0
  li t1, 64
3:
  add t0, t0, t1
  addi t1, t1, -1
  bnez t1, 3b
  li t1, 2080
  bne t0, t1, sum_fail
  li a0, AB_MODE_REG
tb_ab_exit:
  call dl_split_exit
  li s1, 1
5:
  li t0, 1 << 3
  csrc mie, t0
  li t0, AB_MSIP0
  sw zero, 0(t0)
  li t0, AB_MINE
  sw s1, OFF_OUTCOME(t0)
  li t1, 1
  sw t1, OFF_EXITED(t0)
  li t0, AB_CORE0 + AB_HELPER1 * SPM_REGION
6:
  lw t1, OFF_DONE(t0)
  beqz t1, 6b
  li t0, AB_CORE0 + AB_HELPER2 * SPM_REGION
7:
  lw t1, OFF_DONE(t0)
  beqz t1, 7b
  li a0, 1
  j finish
sum_fail:
  li a0, 2
  j finish

  # The thread of cores 2 and 4.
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
  li t0, AB_MINE
  li t1, 1
  sw t1, OFF_READY(t0)
  # from here on the thread may take its helper interrupt and resume after the reload
tb_ab_thread_begin:
  xor t0, s1, s0
  add s1, s1, t0
  addi s0, s0, 1
  li t1, AB_CORE0
  lw t1, OFF_EXITED(t1)
  beqz t1, tb_ab_thread_begin
  li t1, AB_MIN_ITERS
  blt s0, t1, tb_ab_thread_begin
tb_ab_thread_end:
  SL_KEPT_CHECK kept_fail
  li t0, AB_MINE
  sw s1, OFF_SUM(t0)
  li t1, 1
  sw t1, OFF_DONE(t0)
  li a0, 1
  j finish
  # a failure sets the done word all the same, so that core 0 ends
kept_fail:
  li a0, 3
  li t0, AB_MINE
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
