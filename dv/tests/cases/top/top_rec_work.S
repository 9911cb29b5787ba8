# top_rec_work: the workload of the recovery tests: REC_ITERS iterations of a loop that mixes
# ALU, multiply and divide work with word, halfword and byte loads and stores, an AMO on its own
# word and an uncached fabric store and load-back, then the workload of top_prog.S. Built once
# per core with the macros of top_prog.S. Upsets are injected while a core runs the loop
# (tb_rec_loop .. tb_rec_loop_end): every instruction there may be rolled back and re-executed,
# its accesses answered from the replay log; the loop holds no LR/SC pair (an SC after a
# recovery fails by design; top_rec_lrsc.S covers that). Words used: SPM_OWN + 0x1a0 .. 0x1df
# (top_prog.S uses up to 0x184; the stack is the top 16 bytes of the region), fabric
# FAB_RES + 0x20 .. 0x27.
# Exit code: 41 an uncached read-back differs, 42 a scratchpad read-back differs, or
# top_prog.S's.
#include "dl_test.h"

#define main prog_main
#include "top_prog.S"
#undef main

#ifndef REC_ITERS
#define REC_ITERS 48
#endif
#define REC_BASE (SPM_OWN + 0x1a0)

  .section .text, "ax"
  .globl main
  .globl tb_rec_loop
  .globl tb_rec_loop_end
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s6, REC_ITERS
  li s7, REC_BASE
  li s8, FAB_RES + 0x20
  li a2, 0x6b8b4567 + CORE_ID * 0x1000193
  li a7, 0
  # the 16 words start at 0 (Spike's memory does; the scratchpad's initial state is undefined)
  li a3, 16
  mv a4, s7
1:
  sw zero, 0(a4)
  addi a4, a4, 4
  addi a3, a3, -1
  bnez a3, 1b
tb_rec_loop:
  # xorshift state in a2, a running sum in a7
  slli a3, a2, 13
  xor a2, a2, a3
  srli a3, a2, 17
  xor a2, a2, a3
  slli a3, a2, 5
  xor a2, a2, a3
  mul a4, a2, s6
  add a7, a7, a4
  andi a3, a2, 0x3c
  add a4, s7, a3
  # a read-modify-write of one of the 16 words
  lw a5, 0(a4)
  add a5, a5, a2
  sw a5, 0(a4)
  lw a6, 0(a4)
  bne a5, a6, rec_fail_spm
  # halfword and byte stores into the same word, read back
  sh a2, 0(a4)
  sb a7, 3(a4)
  lhu a5, 0(a4)
  zext.h a6, a2
  bne a5, a6, rec_fail_spm
  lbu a5, 3(a4)
  andi a6, a7, 0xff
  bne a5, a6, rec_fail_spm
  # an AMO on word 0, a divide of the sum
  amoadd.w a5, a2, (s7)
  add a7, a7, a5
  ori a3, s6, 1
  divu a5, a7, a3
  remu a6, a7, a3
  add a7, a7, a5
  xor a7, a7, a6
  # uncached: store and read back
  sw a7, 0(s8)
  lw a5, 0(s8)
  bne a5, a7, rec_fail_fab
  addi s6, s6, -1
  bnez s6, tb_rec_loop
tb_rec_loop_end:
  sw a7, 4(s8)
  call prog_main
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
rec_fail_fab:
  li a0, 41
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
rec_fail_spm:
  li a0, 42
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
