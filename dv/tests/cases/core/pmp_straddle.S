# PMP check of both halves of a 32-bit instruction that straddles a 4-byte granule, from U mode:
# second half denied (inside one fetch block and across two fetch blocks), first half denied,
# both allowed, and 16-bit instructions next to a denied granule (the one before it executes,
# the one in it faults at its own address). The handler reads mcause,
# mepc and mtval into registers, so the comparison with Spike (--pmpregions=16) checks that the
# fault is precise and that mtval is the address of the denied halfword.
#include "dl_test.h"
  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  la t0, handler
  csrw mtvec, t0
  # regions 0 .. 3: NA4 without permissions on the granules deny_a .. deny_d (lower numbers
  # win, so they sit before the fabric region)
  la t0, deny_a
  srli t0, t0, 2
  csrw pmpaddr0, t0
  la t0, deny_b
  srli t0, t0, 2
  csrw pmpaddr1, t0
  la t0, deny_c
  srli t0, t0, 2
  csrw pmpaddr2, t0
  la t0, deny_d
  srli t0, t0, 2
  csrw pmpaddr3, t0
  # region 4: NAPOT, the first MiB of the fabric region, RX
  li t0, 0x2001ffff
  csrw pmpaddr4, t0
  li t0, 0x10101010
  csrw pmpcfg0, t0
  li t0, 0x1d
  csrw pmpcfg1, t0
  li s1, 0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, user
  csrw mepc, t0
  mret
back_in_m:
  lw ra, 12(sp)
  addi sp, sp, 16
  li a0, 0
  ret

user:
  li a0, 0
  la t0, fn_second
  jalr ra, 0(t0)
  la t0, fn_cross
  jalr ra, 0(t0)
  la t0, insn_first
  jalr ra, 0(t0)
  la t0, fn_allowed
  jalr ra, 0(t0)
  la t0, fn_rvc
  jalr ra, 0(t0)
  li s1, 1
  ecall

  .align 2
handler:
  csrr t5, mcause
  csrr t6, mepc
  csrr t3, mtval
  li t4, 8
  bne t5, t4, 1f
  li t4, MSTATUS_MPP
  csrs mstatus, t4
  la t4, back_in_m
  csrw mepc, t4
  mret
1:
  # an instruction access fault returns to the caller
  csrw mepc, ra
  mret

  .option push
  .option norvc
  # second half denied, both halves in one fetch block: the instruction at fn_second + 2
  .balign 8
fn_second:
  .2byte 0x0001
  addi a0, a0, 1
  .2byte 0x8082
deny_a = fn_second + 4
  .balign 8
  .2byte 0x0001, 0x0001, 0x0001, 0x0001
  # second half denied across two fetch blocks: the instruction at fn_cross + 6
fn_cross:
  .2byte 0x0001, 0x0001, 0x0001
  addi a0, a0, 2
  .2byte 0x8082
deny_b = fn_cross + 8
  .balign 8
  .2byte 0x0001, 0x0001, 0x0001, 0x0001
  # first half denied: the call enters at insn_first, the upper halfword of deny_c
fn_first:
  .2byte 0x0001, 0x0001, 0x0001
insn_first:
  addi a0, a0, 4
  .2byte 0x8082
deny_c = fn_first + 4
  .balign 8
  .2byte 0x0001, 0x0001, 0x0001, 0x0001
  # both halves allowed
fn_allowed:
  .2byte 0x0001
  addi a0, a0, 8
  .2byte 0x8082
  .balign 8
  .2byte 0x0001, 0x0001, 0x0001, 0x0001
  # c.addi a0, 16 in the upper half of an allowed granule executes; c.jr ra in deny_d faults
fn_rvc:
  .2byte 0x0001
  .2byte 0x0541
  .2byte 0x8082
  .2byte 0x0001
deny_d = fn_rvc + 4
  .balign 8
  .option pop
