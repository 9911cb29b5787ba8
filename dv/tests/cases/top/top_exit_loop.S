# top_exit_loop: the program of a triple that the host splits while it runs a loop of memory
# instructions (redundancy unit document, Split-lock, Exit). Built once per core with the macros
# of top_prog.S (CORE_ID, SPM_OWN, FAB_RES); the test bench gives the members of triple 0 core
# 0's build as their boot address, so every member runs this build and the test start code
# (crt0) writes every register first. In the triple every member reads the group's hart ID, 0,
# and runs the loop; a helper that the exit clears boots again from the same address with its
# own hart ID, which sends it to tb_ex_park (interrupts off, a WFI loop) before any access.
# Hart 0: EX_ITERS iterations of a load, an add and a store of the scratchpad word EX_WORD, an
# amoadd.w of EX_AMO_INC on the scratchpad word EX_AMO (the next bank) and an uncached store of
# (iteration << 16) | word to the fabric word EX_FAB; every loaded value and the AMO's old value
# are checked against the iteration. Final values: EX_WORD = EX_ITERS * EX_STEP, EX_AMO =
# EX_ITERS * EX_AMO_INC, EX_FAB = ((EX_ITERS - 1) << 16) | (EX_ITERS * EX_STEP); the test bench
# reads them too (its constants are these).
# Exit code (tohost): 0 pass, 2 a loaded word differs, 3 an AMO's old value differs, 4 .. 6 a
# final value differs (the word, the AMO word, the fabric word).
#include "dl_test.h"

  .option arch, +zicsr

#define EX_ITERS 16
#define EX_STEP 7
#define EX_AMO_INC 0x101
#define EX_WORD (SPM_OWN + 0x100)
#define EX_AMO (SPM_OWN + 0x104)
#define EX_FAB (FAB_RES + 0x40)

  .section .text, "ax"
  .globl main
  .globl tb_ex_loop
  .globl tb_ex_lw
  .globl tb_ex_sw
  .globl tb_ex_amo
  .globl tb_ex_fab
  .globl tb_ex_loop_end
  .globl tb_ex_park
main:
  csrr t0, mhartid
  bnez t0, tb_ex_park
  li s0, EX_WORD
  li s1, EX_AMO
  li s2, EX_FAB
  li s3, EX_ITERS
  li s4, EX_AMO_INC
  # s5 the iteration, s6 the word's expected value, s7 the AMO word's
  li s5, 0
  li s6, 0
  li s7, 0
  sw zero, 0(s0)
  sw zero, 0(s1)
tb_ex_loop:
tb_ex_lw:
  lw a0, 0(s0)
  bne a0, s6, ex_fail_word
  addi a0, a0, EX_STEP
tb_ex_sw:
  sw a0, 0(s0)
tb_ex_amo:
  amoadd.w a1, s4, (s1)
  bne a1, s7, ex_fail_amo
  add s7, s7, s4
  slli a2, s5, 16
  or a2, a2, a0
tb_ex_fab:
  sw a2, 0(s2)
  addi s6, s6, EX_STEP
  addi s5, s5, 1
  bne s5, s3, tb_ex_loop
tb_ex_loop_end:
  lw a0, 0(s0)
  li t0, EX_ITERS * EX_STEP
  bne a0, t0, ex_fail_end_word
  lw a1, 0(s1)
  li t0, EX_ITERS * EX_AMO_INC
  bne a1, t0, ex_fail_end_amo
  lw a2, 0(s2)
  li t0, ((EX_ITERS - 1) << 16) | (EX_ITERS * EX_STEP)
  bne a2, t0, ex_fail_end_fab
  li a0, 0
  ret
ex_fail_word:
  li a0, 2
  ret
ex_fail_amo:
  li a0, 3
  ret
ex_fail_end_word:
  li a0, 4
  ret
ex_fail_end_amo:
  li a0, 5
  ret
ex_fail_end_fab:
  li a0, 6
  ret

  # A core other than hart 0 (a helper after the exit): nothing but a WFI loop.
tb_ex_park:
  csrw mie, zero
  csrci mstatus, 8
1:
  wfi
  j 1b
