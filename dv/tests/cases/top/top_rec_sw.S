# top_rec_sw: the workload of the software re-synchronization test (top_test_rec_software),
# linked after the software's start code and routines (sw/boot.S, sw/split_lock.S,
# sw/resync.S) instead of the test start code, so that a triple cleared for its software
# reload boots into sw/boot.S's reload. Built once per core with the macros of top_prog.S.
# The core boots at _rsw_reset (the fabric origin), which writes 0 to every register and jumps
# to sw/boot.S's _start; boot.S
# calls main with its own stack (the top of the scratchpad, where the handler's frames go).
# main enables the software re-synchronization interrupt, runs REC_ITERS iterations of a loop
# (tb_rec_loop .. tb_rec_loop_end) of ALU, multiply and divide work with word, halfword and
# byte loads and stores of its region, an AMO, and uncached fabric stores and loads, then
# top_prog.S's workload, and ends through tohost: (code << 1) | 1, code 0 a pass, 41 an
# uncached read-back differs, 42 a scratchpad read-back differs, or top_prog.S's code.
# Spike runs the same image from main (link option -e main for the reference build): main uses
# no register that it has not written and no stack, so its records are the same whether
# boot.S or Spike's boot ROM ran before it; every commit below main's address (the start code,
# the trap entry, the save and the reload) is outside Spike's trace.
# Words used: SPM_OWN + 0x000 .. 0x184 (top_prog.S), + 0x1a0 .. 0x1df (the loop); fabric
# FAB_RES + 0x00 .. 0x0b (top_prog.S), + 0x20 .. 0x2f (the loop).
#include "dl_cluster_regs.h"

#ifndef REC_ITERS
#define REC_ITERS 64
#endif
#define REC_BASE (SPM_OWN + 0x1a0)

  .section .text.init, "ax"
  .globl _rsw_reset
_rsw_reset:
  # every register from a known value before boot.S's first access (a group formed before
  # startup compares every field of an access; boot.S leaves this to the reset code)
  .irp r, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  li x\r, 0
  .endr
  .irp r, 24, 25, 26, 27, 28, 29, 30, 31
  li x\r, 0
  .endr
  j _start

  .section .text, "ax"
  .globl main
  .globl tb_rsw_main
  .globl tb_rec_loop
  .globl tb_rec_loop_end
main:
tb_rsw_main:
  li t0, 1 << DL_IRQ_PLAT_RECOVERY_BIT
  csrs mie, t0
  csrsi mstatus, 8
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
  # a read-modify-write of one of the 16 words, halfword and byte stores into it, read back
  lw a5, 0(a4)
  add a5, a5, a2
  sw a5, 0(a4)
  sh a2, 0(a4)
  sb a7, 3(a4)
  lhu a5, 0(a4)
  zext.h a6, a2
  bne a5, a6, rec_fail_spm
  # an AMO on word 0, a divide of the sum
  amoadd.w a5, a2, (s7)
  add a7, a7, a5
  ori a3, s6, 1
  divu a5, a7, a3
  remu a6, a7, a3
  add a7, a7, a5
  xor a7, a7, a6
  # uncached: stores and loads of four words
  sw a7, 0(s8)
  sw a2, 4(s8)
  lw a5, 0(s8)
  bne a5, a7, rec_fail_fab
  sh a5, 8(s8)
  lw a6, 4(s8)
  bne a6, a2, rec_fail_fab
  sb a6, 12(s8)
  lhu a5, 8(s8)
  zext.h a6, a7
  bne a5, a6, rec_fail_fab
  addi s6, s6, -1
  bnez s6, tb_rec_loop
tb_rec_loop_end:
  sw a7, 4(s8)
  call prog_main
  j rsw_exit
rec_fail_fab:
  li a0, 41
  j rsw_exit
rec_fail_spm:
  li a0, 42
rsw_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sw zero, 4(t0)
  sw a0, 0(t0)
2:
  j 2b

#define main prog_main
#include "top_prog.S"
#undef main

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
