# top_sl_unit: interrupt routing (SL_IRQ) or work-queue pops (SL_WQ) while a group forms and
# splits through split-lock, linked with the routines of sw/ (boot.S, split_lock.S) instead of
# the test start code, like top_sl_switch.S (whose entry, section, exit and threads this
# follows). Built once per core with CORE_ID, NUM_CORES, SPM_OWN (the core's region),
# SPM_REGION (region bytes) and SL_TRIPLE (1: triple 0, 0: pair 0).
# Core 0, the group's main core: waits until every other core is ready and for the test bench's
# go word, calls dl_split_enter on its mode register (tb_sl_enter), runs the section as the
# group (tb_sl_critical), calls dl_split_exit (tb_sl_exit), sets its exited word and waits for
# every other core's done word. Every other core runs its own thread (tb_sl_thread_begin ..
# tb_sl_thread_end): s2 .. s11 hold constants of its own, s1 a running sum, until the exited
# word is set and at least SL_MIN_ITERS iterations ran; it then checks s2 .. s11, which a
# helper's state save and reload must keep.
# * SL_IRQ: the group's section claims (CLAIM of its own target through the alias page, read
#   until bit 31 is set) and completes interrupt lines until it has claimed every line of its
#   want word; every other core whose want word is not 0 does the same after its loop, back in
#   its thread. No core enables the external interrupt in mie: the claims poll.
# * SL_WQ: the group's section makes want blocking pops (POP of its own pop block through the
#   alias page, re-issued on the retry value), storing each descriptor's low and high words;
#   every other core whose want word is not 0 makes its want pops first in its thread (parked
#   there when its helper interrupt comes: the interrupt withdraws the pop, and the thread
#   re-issues it after the reload).
# Every core ends through tohost: 1 pass, or a failure code (2 the section's sum, 3 a kept
# register, 5 the entry was refused, 7 a pop's status neither a descriptor nor a retry); a
# thread sets its done word on a failure too.
# Words of a core's region, from +0x100 (the test bench zeroes them before the cores start):
# +0x00 ready, +0x04 done, +0x08 exited (core 0), +0x0C the thread's sum, +0x14 go (test bench,
# core 0), +0x1C want (test bench: SL_IRQ the mask of lines 0 .. 31 to claim, SL_WQ the number
# of pops, at most 4), +0x20 got (SL_IRQ the mask of lines claimed, SL_WQ the pops made), +0x24
# the claims answered (SL_IRQ), +0x40 + 8i the i-th descriptor (low word, high word).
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
#define OFF_GO 0x14
#define OFF_WANT 0x1C
#define OFF_GOT 0x20
#define OFF_CLAIMS 0x24
#define OFF_DESC 0x40
#define OWN_CLAIM (DL_CORE_ALIAS_BASE + DL_ALIAS_IRQ_OFFSET + DL_IC_CLAIM_OFF)
#define OWN_POP DL_CORE_WQ_ALIAS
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
  li t0, SL_MINE
3:
  lw t2, OFF_GO(t0)
  beqz t2, 3b
  li a0, SL_MODE_REG
tb_sl_enter:
  call dl_split_enter
  bnez a0, enter_refused
tb_sl_critical:
  call unit_work
  bnez a0, finish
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

  # unit_work: this core's claims (SL_IRQ) or pops (SL_WQ) of its want word; a0 = 0, or a
  # failure code. Uses t0 .. t6 and a0 .. a2 only.
unit_work:
  li t3, SL_MINE
  lw t4, OFF_WANT(t3)
  li a0, 0
  beqz t4, 9f
#ifdef SL_IRQ
  li t5, 0              # lines claimed
  li t6, 0              # claims answered
  li t1, OWN_CLAIM
8:
  lw t0, 0(t1)
  bgez t0, 8b           # bit 31 clear: nothing claimed
  andi t0, t0, 63
  sw t0, 0(t1)          # complete
  addi t6, t6, 1
  li t2, 1
  sll t2, t2, t0
  or t5, t5, t2
  and t2, t5, t4
  bne t2, t4, 8b
  sw t5, OFF_GOT(t3)
  sw t6, OFF_CLAIMS(t3)
#else
  li t5, 0              # pops made
  addi t6, t3, OFF_DESC
  li t1, OWN_POP
8:
  lw a1, 0x0(t1)
  li t0, SL_RETRY
  bne a1, t0, 10f
  # the retry value: a withdrawn pop (RETRY, re-issued) or a descriptor whose low word it is
  lw t0, 0xC(t1)
  andi t0, t0, 7
  addi t0, t0, -3
  beqz t0, 8b
  addi t0, t0, 2
  beqz t0, 10f
  li a0, 7
  ret
10:
  lw a2, 0x8(t1)
  sw a1, 0(t6)
  sw a2, 4(t6)
  addi t6, t6, 8
  addi t5, t5, 1
  sw t5, OFF_GOT(t3)
  blt t5, t4, 8b
#endif
9:
  ret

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
  li t0, SL_MINE
  li t1, 1
  sw t1, OFF_READY(t0)
  # from here on the thread may take its helper interrupt and resume after the reload
tb_sl_thread_begin:
#ifdef SL_WQ
  call unit_work
  bnez a0, thread_fail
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
#ifdef SL_IRQ
  call unit_work
  bnez a0, thread_fail
#endif
  SL_KEPT_CHECK kept_fail
  li t0, SL_MINE
  sw s1, OFF_SUM(t0)
  li t1, 1
  sw t1, OFF_DONE(t0)
  li a0, 1
  j finish
  # the thread's failures: the done word is set all the same, so that core 0 ends and the exit
  # value names the failure
kept_fail:
  li a0, 3
thread_fail:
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
