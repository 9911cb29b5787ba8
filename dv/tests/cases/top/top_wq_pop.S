# top_wq_pop: try-pops back to back through the core's own pop block of the alias page, for the
# measurement of the work-queue dispatcher's pop rate (top-level test top_wq_pop). Built once per
# core with the macros of top_prog.S and POPS_N; ends with top_prog.S's workload.
# The unit part (tb_unit_begin .. tb_unit_end, left out of the Spike comparison; the reference
# build returns at once) issues POPS_N loads of TRYPOP, unrolled, each followed by one XOR into
# s5, so that a core has its next pop on the register bus as soon as the last one is answered
# (an uncached load blocks until its response); both builds have the same layout (.org). The
# test bench has filled every queue before boot with more descriptors than the cores pop, so
# every pop returns a descriptor; the unit monitor compares every answer with the work-queue
# model.
#include "dl_test.h"

#define main prog_main
#include "top_prog.S"
#undef main

#ifndef POPS_N
#define POPS_N 40
#endif

  .section .text, "ax"
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  call tb_wq_pops
  call prog_main
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

  .section .text.unit, "ax"
  .balign 64
  .globl tb_unit_begin
tb_unit_begin:
  .globl tb_wq_pops
tb_wq_pops:
#ifdef TOP_SPIKE_REF
  ret
#else
  li t0, PERIPH_BASE + 0xF400
  li s5, 0
  .rept POPS_N
  lw t1, 4(t0)
  xor s5, s5, t1
  .endr
  li t0, 0
  li t1, 0
  li s5, 0
  ret
#endif
  .org tb_unit_begin + 8 * POPS_N + 64
  .globl tb_unit_end
tb_unit_end:
