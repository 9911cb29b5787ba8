# top_debug: the program of the debug tests: a loop of DEBUG_LOOPS iterations (a pseudo-random
# value in a2 stored to and loaded from the core's own word at SPM_OWN + 0x1c0 and summed into
# s6), then the workload of top_prog.S. The loop gives the debugger a long stretch of code to
# halt, step and set triggers in while the other cores run; top_prog.S ends the run. Built
# once per core with the macros of top_prog.S and DEBUG_LOOPS.
# Words used here: SPM_OWN + 0x1c0 (top_prog.S uses up to 0x184). tb_debug_ebreak and
# tb_debug_ecall (with DEBUG_TRAP): see below.
#include "dl_test.h"

#define main prog_main
#include "top_prog.S"
#undef main

#ifndef DEBUG_LOOPS
#define DEBUG_LOOPS 2000
#endif

  .section .text, "ax"
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  li a1, DEBUG_LOOPS
  li a2, 0x1234567 + CORE_ID
  li a3, SPM_OWN + 0x1c0
  li s6, 0
  .globl tb_debug_loop
tb_debug_loop:
  slli a4, a2, 3
  xor a2, a2, a4
  srli a4, a2, 7
  add a2, a2, a4
  sw a2, 0(a3)
  lw a5, 0(a3)
  add s6, s6, a5
  addi a1, a1, -1
  bnez a1, tb_debug_loop
  # With DEBUG_EBREAK, core 1 executes an ebreak here (the debugger has set dcsr.ebreakm, so it
  # enters debug mode and the debugger resumes it after the ebreak); Spike's reference build
  # (TOP_SPIKE_REF) and every other core have a nop of the same size.
  .option push
  .option norvc
  .globl tb_debug_ebreak
tb_debug_ebreak:
#if defined(DEBUG_EBREAK) && (CORE_ID == 1) && !defined(TOP_SPIKE_REF)
  ebreak
#else
  nop
#endif
#ifdef DEBUG_TRAP
  # With DEBUG_TRAP, an ecall into a handler of this file that returns past it.
  csrr s7, mtvec
  la t0, tb_debug_handler
  csrw mtvec, t0
  .globl tb_debug_ecall
tb_debug_ecall:
  ecall
  csrw mtvec, s7
#endif
  .option pop
  call prog_main
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

#ifdef DEBUG_TRAP
  .balign 4
  .globl tb_debug_handler
tb_debug_handler:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
#endif
