# top_rec_wqpop: the workload of the test of a fault while a queue pop is outstanding: WQ_POPS
# blocking pops (POP of the core's own pop block, through the alias page) from the work queue
# whose affinity holds this core, each descriptor's words stored in turn at SPM_OWN + 0x1a0,
# then the workload of top_prog.S. Built once per core with the macros of top_prog.S. A pop
# that returns the retry value (RegRetryValue, a withdrawn pop: POP_STATUS RESULT = RETRY) is
# re-issued. tb_wq_pop .. tb_wq_pop_end is outside Spike's trace: Spike has no work queue, and
# its reference build (TOP_SPIKE_REF) puts the descriptor that the test bench pushes as the
# i-th for this core (high word 0xD000_0000 + CORE_ID << 16 + i, low word 0xA000_0000 +
# CORE_ID << 16 + i) into a0 and a1 instead; both builds leave t0 and t1 at 0 and have the
# same size. The test bench upsets the group while its pop is parked.
# Exit code: 44 POP_STATUS holds neither a descriptor nor a retry after the retry value, or
# top_prog.S's.
#include "dl_test.h"

#define main prog_main
#include "top_prog.S"
#undef main

#ifndef WQ_POPS
#define WQ_POPS 6
#endif
#define WQ_POP_BLOCK 0x1020F400
#define WQ_OUT (SPM_OWN + 0x1a0)
#define WQ_POP_BYTES 64

  .section .text, "ax"
  .globl main
  .globl tb_rec_loop
  .globl tb_rec_loop_end
  .globl tb_wq_pop
  .globl tb_wq_pop_end
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li s6, 0
  li s7, WQ_OUT
tb_rec_loop:
  .option push
  .option norvc
tb_wq_pop:
#ifdef TOP_SPIKE_REF
  li a0, 0xA0000000 + (CORE_ID << 16)
  add a0, a0, s6
  li a1, 0xD0000000 + (CORE_ID << 16)
  add a1, a1, s6
#else
  li t1, WQ_POP_BLOCK
1:
  lw a0, 0x0(t1)
  li t0, -1
  bne a0, t0, 2f
  # the retry value: a withdrawn pop (RETRY, re-issued) or a descriptor whose low word it is
  lw t0, 0xC(t1)
  andi t0, t0, 7
  addi t0, t0, -3
  beqz t0, 1b
  addi t0, t0, 2
  beqz t0, 2f
  li a0, 44
  j wq_fail
2:
  lw a1, 0x8(t1)
#endif
  li t0, 0
  li t1, 0
  .fill (WQ_POP_BYTES - (. - tb_wq_pop)) / 4, 4, 0x00000013
tb_wq_pop_end:
  .option pop
  sw a0, 0(s7)
  sw a1, 4(s7)
  addi s7, s7, 8
  addi s6, s6, 1
  li t2, WQ_POPS
  blt s6, t2, tb_rec_loop
tb_rec_loop_end:
  call prog_main
wq_fail:
  lw ra, 12(sp)
  addi sp, sp, 16
  ret
