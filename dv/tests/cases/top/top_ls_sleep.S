# top_ls_sleep: the workload of the lockstep sleep test: a barrier wait, a WFI and a blocking
# pop, then the workload of top_prog.S. Built once per core with the macros of top_prog.S. A
# group runs its main core's build, so it sleeps and wakes as one logical core.
# * tb_ls_bar: phase word 1, then (cores other than 0: after a delay loop of LS_DELAY * CORE_ID
#   iterations, so that a group with main core 0 arrives first) BAR_WAIT of barrier 0 through
#   the alias page, re-issued on the retry value (a withdrawn wait).
# * tb_ls_wfi: phase word 2, mie.MSIE set with mstatus.MIE 0, WFI until the core's own MSIP
#   (alias page) reads 1, which the test bench sets once the core sleeps; MSIP written 0, MSIE
#   cleared.
# * tb_ls_pop: phase word 3, a blocking POP of the core's own pop block through the alias page
#   (re-issued on the retry value when POP_STATUS says RETRY), the descriptor's high word from
#   POP_HI; phase word 4.
# tb_ls_unit .. tb_ls_unit_end is outside Spike's trace (Spike has no event unit or work queue);
# the reference build (TOP_SPIKE_REF) jumps over the range's code and puts the descriptor that the test bench pushes for this
# core (high word 0xD000_0000 + CORE_ID << 16, low word 0xA000_0000 + CORE_ID << 16) into a1
# and a0 instead; both builds leave t0 .. t2 at 0 and have the same size. After the range the
# descriptor is stored at SPM_OWN + 0x1a0, where the memory image compares it.
# The phase word: SPM_SHARED + 0x40 + 0x40 * CORE_ID (outside the program's own region).
# Exit code: 44 POP_STATUS holds neither a descriptor nor a retry after the retry value, or
# top_prog.S's.
#include "dl_test.h"

#define main prog_main
#include "top_prog.S"
#undef main

#ifndef LS_DELAY
#define LS_DELAY 400
#endif
#define LS_ALIAS 0x1020F000
#define LS_BAR_WAIT0 (LS_ALIAS + 0x108)
#define LS_MSIP (LS_ALIAS + 0x010)
#define LS_POP (LS_ALIAS + 0x400)
#define LS_PHASE (SPM_SHARED + 0x40 + 0x40 * CORE_ID)
#define LS_OUT (SPM_OWN + 0x1a0)
#define LS_UNIT_BYTES 256

  .section .text, "ax"
  .globl main
  .globl tb_ls_unit
  .globl tb_ls_bar
  .globl tb_ls_wfi
  .globl tb_ls_pop
  .globl tb_ls_unit_end
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  .option push
  .option norvc
tb_ls_unit:
  # the reference build skips the code of the range, which both builds have at the same
  # addresses, so that their symbols are the same
#ifdef TOP_SPIKE_REF
  lui a0, %hi(0xA0000000 + (CORE_ID << 16))
  addi a0, a0, %lo(0xA0000000 + (CORE_ID << 16))
  lui a1, %hi(0xD0000000 + (CORE_ID << 16))
  addi a1, a1, %lo(0xD0000000 + (CORE_ID << 16))
  j 7f
#else
  .rept 5
  nop
  .endr
#endif
  li t2, LS_PHASE
tb_ls_bar:
  li t0, 1
  sw t0, 0(t2)
  li t0, LS_DELAY * CORE_ID
  beqz t0, 2f
1:
  addi t0, t0, -1
  bnez t0, 1b
2:
  li t1, LS_BAR_WAIT0
3:
  lw t0, 0(t1)
  addi t0, t0, 1
  beqz t0, 3b
tb_ls_wfi:
  li t0, 2
  sw t0, 0(t2)
  li t0, 8
  csrs mie, t0
  li t1, LS_MSIP
4:
  wfi
  lw t0, 0(t1)
  beqz t0, 4b
  sw zero, 0(t1)
  li t0, 8
  csrc mie, t0
tb_ls_pop:
  li t0, 3
  sw t0, 0(t2)
  li t1, LS_POP
5:
  lw a0, 0x0(t1)
  li t0, -1
  bne a0, t0, 6f
  # the retry value: a withdrawn pop (RETRY, re-issued) or a descriptor whose low word it is
  lw t0, 0xC(t1)
  andi t0, t0, 7
  addi t0, t0, -3
  beqz t0, 5b
  addi t0, t0, 2
  beqz t0, 6f
  li a0, 44
  j ls_fail
6:
  lw a1, 0x8(t1)
  li t0, 4
  sw t0, 0(t2)
7:
  li t0, 0
  li t1, 0
  li t2, 0
  .fill (LS_UNIT_BYTES - (. - tb_ls_unit)) / 4, 4, 0x00000013
tb_ls_unit_end:
  .option pop
  li t0, LS_OUT
  sw a0, 0(t0)
  sw a1, 4(t0)
  li t0, 0
  call prog_main
ls_fail:
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

