# top_rec_lrsc: the workload of the LR/SC recovery test: LRSC_ITERS iterations of a loop whose
# LR/SC pair on the core's own word holds an unsigned divide between the LR and the SC (the
# iterative divider keeps the reservation open for tens of cycles, the window in which the test
# bench injects an upset), then the workload of top_prog.S. Built once per core with the macros
# of top_prog.S. Spike's SCs all succeed (nothing else writes the word); after a recovery the
# group's reservation is cleared and the SC fails, and tb_lrsc_fix (outside Spike's trace: the
# test bench skips its commits) repeats the LR/SC with the same update until it succeeds and
# returns to tb_lrsc_back with every register as Spike's successful path leaves it.
# Words used: SPM_OWN + 0x1e0 (top_prog.S uses up to 0x184, the stack is the top 16 bytes of
# the region).
# Exit code: 43 the word differs from the sum of the updates, or top_prog.S's.
#include "dl_test.h"

#define main prog_main
#include "top_prog.S"
#undef main

#ifndef LRSC_ITERS
#define LRSC_ITERS 40
#endif
#define LRSC_WORD (SPM_OWN + 0x1e0)

  .section .text, "ax"
  .globl main
  .globl tb_rec_loop
  .globl tb_rec_loop_end
  .globl tb_lrsc_lr
  .globl tb_lrsc_sc
  .globl tb_lrsc_fix
  .globl tb_lrsc_fix_end
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s6, LRSC_ITERS
  li s7, LRSC_WORD
  sw zero, 0(s7)
  li a2, 0x3c6ef372 + CORE_ID * 0x1000193
  li a7, 0
tb_rec_loop:
  # xorshift state in a2
  slli a3, a2, 13
  xor a2, a2, a3
  srli a3, a2, 17
  xor a2, a2, a3
  slli a3, a2, 5
  xor a2, a2, a3
  ori a3, s6, 1
tb_lrsc_lr:
  lr.w a5, (s7)
  divu a4, a2, a3
  add a5, a5, a4
  addi a5, a5, 1
tb_lrsc_sc:
  sc.w a6, a5, (s7)
  bnez a6, tb_lrsc_fix
tb_lrsc_back:
  # the expected word: the sum of the updates
  add a7, a7, a4
  addi a7, a7, 1
  addi s6, s6, -1
  bnez s6, tb_rec_loop
tb_rec_loop_end:
  lw a5, 0(s7)
  bne a5, a7, lrsc_fail
  call prog_main
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
lrsc_fail:
  li a0, 43
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

  # A failed SC: the same update again (a4 holds the increment) until an SC succeeds.
tb_lrsc_fix:
  lr.w a5, (s7)
  add a5, a5, a4
  addi a5, a5, 1
  sc.w a6, a5, (s7)
  bnez a6, tb_lrsc_fix
  j tb_lrsc_back
tb_lrsc_fix_end:
