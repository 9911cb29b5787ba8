# top_traps: the core's synchronous exceptions at the top level, each taken precisely and
# checked (mcause, mepc, mtval; a faulting load leaves its destination unchanged), then the
# workload of top_prog.S. Built once per core with the macros of top_prog.S and SPM_NAPOT (the
# pmpaddr value of one NAPOT region over the whole scratchpad). Compared with Spike throughout,
# except the routine tb_xfetch_setup .. tb_xfetch_setup_end (below). Architecture, Address map
# and Errors; core document, Load/store unit and exception priorities:
#   1. address-map holes (below the scratchpad, past it, above the peripherals): lw, lbu, sw,
#      AMO, LR and SC raise load (lw, lbu, LR) or store/AMO (sw, AMO, SC) access faults,
#      mtval = the address; nothing is sent
#   2. AMO, LR and SC to a peripheral register and to the fabric region: the data router answers
#      them with an error, so load (LR) or store/AMO access faults; no AXI access (the test
#      bench checks that the fabric addresses, outside Spike's memory, see no burst)
#   3. misaligned lw, lh, sw, sh, AMO, LR, SC in the own and another core's scratchpad region,
#      a peripheral register, the fabric region and a hole: load or store/AMO address-misaligned
#      exceptions (misaligned comes before access fault), mtval = the address
#   4. U mode under PMP (entry 0: 16 bytes of the own region, entry 1: 16 bytes of region 7,
#      both without permissions; entry 2: everything, RWX): loads, stores and an AMO there are
#      access faults; a machine CSR read is an illegal instruction; ecall from U (cause 8)
#      returns to M
#   5. illegal instructions in M (unimp, a write to the read-only mhartid; mtval = the
#      instruction bits) and ebreak (breakpoint, mtval = its PC)
#   6. instruction fetches outside the fabric region: a jump to a peripheral register, to a
#      hole, to the own and to another core's scratchpad region is an instruction access fault
#      at the target, mtval = the target (the cluster fetches from the fabric region only)
# Spike maps the fabric region and the scratchpad as memory, so it would execute from the
# scratchpad: the reference build (TOP_SPIKE_REF) sets, in tb_xfetch_setup, a locked PMP entry 3
# over the scratchpad with read and write but no execute, so that Spike raises the same
# instruction access faults there; the core build runs nops of the same size instead (the
# cluster's fault comes from the address map alone), and the routine is left out of the
# comparison. Every other address used here is outside Spike's memories, where Spike faults as
# the cluster does. Words used: SPM_OWN + 0x190 .. 0x1bf (top_prog.S uses up to 0x184), and
# SPM_SHARED + 0x100 .. 0x11f (denied or misaligned only: never written).
#include "dl_test.h"

#define main prog_main
#include "top_prog.S"
#undef main

#define REC        (SPM_OWN + 0x190)
#define DENY_OWN   (SPM_OWN + 0x1a0)
#define MIS_OWN    (SPM_OWN + 0x1b0)
#define DENY_OTHER (SPM_SHARED + 0x100)
#define MIS_OTHER  (SPM_SHARED + 0x110)
#define REG_ID     0x10200000
#define FAB_NOMEM  (0x80600000 + CORE_ID * 0x1000)
#define HOLE_LOW   (0x08000000 + CORE_ID * 0x100)
#define HOLE_SPM   (0x10100000 + CORE_ID * 0x100)
#define HOLE_HIGH  (0x40000000 + CORE_ID * 0x100)

  .globl tb_fab_nomem
  .set tb_fab_nomem, FAB_NOMEM

# Fails with code n unless the handler recorded cause c at epc e (a label) with mtval v (a
# constant); clears the record (uses t0, t6).
#define EXPECT(c, e, v, n) \
  lw t0, 0(s6); CHECK(t0, c, n); \
  lw t0, 4(s6); la t6, e; beq t0, t6, 8f; FAIL(n); 8: \
  lw t0, 8(s6); CHECK(t0, v, n); \
  sw zero, 0(s6)

# The same with mtval = the PC (a label).
#define EXPECT_PC(c, e, n) \
  lw t0, 0(s6); CHECK(t0, c, n); \
  lw t0, 4(s6); la t6, e; beq t0, t6, 8f; FAIL(n); 8: \
  lw t0, 8(s6); beq t0, t6, 9f; FAIL(n); 9: \
  sw zero, 0(s6)

# An instruction access fault at target address a (mepc = mtval = a); the handler returns to ra.
#define EXPECT_FETCH(a, n) \
  lw t0, 0(s6); CHECK(t0, 1, n); \
  lw t0, 4(s6); CHECK(t0, a, n); \
  lw t0, 8(s6); CHECK(t0, a, n); \
  sw zero, 0(s6)

# Misaligned accesses at base register r (holding constant b, a word address): codes n .. n+6.
#define MISALIGNED(r, b, n) \
m_lw_##n: lw a1, 1(r); CHECK(a1, 0x5a5a, n); EXPECT(4, m_lw_##n, b + 1, n); \
m_lh_##n: lh a1, 3(r); CHECK(a1, 0x5a5a, n + 1); EXPECT(4, m_lh_##n, b + 3, n + 1); \
m_sw_##n: sw a1, 2(r); EXPECT(6, m_sw_##n, b + 2, n + 2); \
m_sh_##n: sh a1, 1(r); EXPECT(6, m_sh_##n, b + 1, n + 3); \
  addi t1, r, 2; \
m_amo_##n: amoadd.w a1, a2, (t1); CHECK(a1, 0x5a5a, n + 4); EXPECT(6, m_amo_##n, b + 2, n + 4); \
  addi t1, r, 1; \
m_lr_##n: lr.w a1, (t1); CHECK(a1, 0x5a5a, n + 5); EXPECT(4, m_lr_##n, b + 1, n + 5); \
  addi t1, r, 3; \
m_sc_##n: sc.w a1, a2, (t1); CHECK(a1, 0x5a5a, n + 6); EXPECT(6, m_sc_##n, b + 3, n + 6)

  .section .text, "ax"
  .option push
  .option norvc
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  la t0, trap_handler
  csrw mtvec, t0
  li s6, REC
  sw zero, 0(s6)
  li a1, 0x5a5a
  li a2, 0x77

  # 1. holes: access faults, destination unchanged
  li s1, HOLE_LOW
  li s2, HOLE_SPM
  li s3, HOLE_HIGH
h_lw:
  lw a1, 0(s1)
  CHECK(a1, 0x5a5a, 1)
  EXPECT(5, h_lw, HOLE_LOW, 1)
h_lbu:
  lbu a1, 3(s3)
  CHECK(a1, 0x5a5a, 2)
  EXPECT(5, h_lbu, HOLE_HIGH + 3, 2)
h_sw:
  sw a1, 4(s2)
  EXPECT(7, h_sw, HOLE_SPM + 4, 3)
h_amo:
  amoadd.w a1, a2, (s3)
  CHECK(a1, 0x5a5a, 4)
  EXPECT(7, h_amo, HOLE_HIGH, 4)
h_lr:
  lr.w a1, (s2)
  CHECK(a1, 0x5a5a, 5)
  EXPECT(5, h_lr, HOLE_SPM, 5)
h_sc:
  sc.w a1, a2, (s1)
  CHECK(a1, 0x5a5a, 6)
  EXPECT(7, h_sc, HOLE_LOW, 6)

  # 2. AMO, LR and SC to a peripheral register and to the fabric region
  li s4, REG_ID
  li s5, FAB_NOMEM
p_amo:
  amoswap.w a1, a2, (s4)
  CHECK(a1, 0x5a5a, 10)
  EXPECT(7, p_amo, REG_ID, 10)
p_amoor:
  amoor.w a1, a2, (s4)
  CHECK(a1, 0x5a5a, 11)
  EXPECT(7, p_amoor, REG_ID, 11)
p_lr:
  lr.w a1, (s4)
  CHECK(a1, 0x5a5a, 12)
  EXPECT(5, p_lr, REG_ID, 12)
p_sc:
  sc.w a1, a2, (s4)
  CHECK(a1, 0x5a5a, 13)
  EXPECT(7, p_sc, REG_ID, 13)
f_amo:
  amoadd.w a1, a2, (s5)
  CHECK(a1, 0x5a5a, 14)
  EXPECT(7, f_amo, FAB_NOMEM, 14)
f_amomax:
  amomaxu.w a1, a2, (s5)
  CHECK(a1, 0x5a5a, 15)
  EXPECT(7, f_amomax, FAB_NOMEM, 15)
f_lr:
  lr.w a1, (s5)
  CHECK(a1, 0x5a5a, 16)
  EXPECT(5, f_lr, FAB_NOMEM, 16)
f_sc:
  sc.w a1, a2, (s5)
  CHECK(a1, 0x5a5a, 17)
  EXPECT(7, f_sc, FAB_NOMEM, 17)

  # 3. misaligned accesses in every region
  li s7, MIS_OWN
  MISALIGNED(s7, MIS_OWN, 20)
  li s7, MIS_OTHER
  MISALIGNED(s7, MIS_OTHER, 30)
  li s7, REG_ID
  MISALIGNED(s7, REG_ID, 40)
  li s7, FAB_RES
  MISALIGNED(s7, FAB_RES, 50)
  li s7, HOLE_HIGH
  MISALIGNED(s7, HOLE_HIGH, 60)

  # 4. U mode under PMP
  li s8, DENY_OWN
  li s9, DENY_OTHER
  li t0, (DENY_OWN >> 2) | 1
  csrw pmpaddr0, t0
  li t0, (DENY_OTHER >> 2) | 1
  csrw pmpaddr1, t0
  li t0, -1
  csrw pmpaddr2, t0
  li t0, 0x001f1818
  csrw pmpcfg0, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, u_code
  csrw mepc, t0
  mret
u_code:
u_lw_own:
  lw a1, 4(s8)
  CHECK(a1, 0x5a5a, 70)
  EXPECT(5, u_lw_own, DENY_OWN + 4, 70)
u_sw_own:
  sw a1, 8(s8)
  EXPECT(7, u_sw_own, DENY_OWN + 8, 71)
u_amo_own:
  amoadd.w a1, a2, (s8)
  CHECK(a1, 0x5a5a, 72)
  EXPECT(7, u_amo_own, DENY_OWN, 72)
u_lw_other:
  lw a1, 0(s9)
  CHECK(a1, 0x5a5a, 73)
  EXPECT(5, u_lw_other, DENY_OTHER, 73)
u_sh_other:
  sh a1, 6(s9)
  EXPECT(7, u_sh_other, DENY_OTHER + 6, 74)
u_csr:
  csrr a1, mscratch
  CHECK(a1, 0x5a5a, 75)
  EXPECT(2, u_csr, 0x340025f3, 75)
u_ecall:
  ecall
  EXPECT(8, u_ecall, 0, 76)
  # back in M mode
  csrw pmpcfg0, zero

  # 5. illegal instructions and ebreak in M mode
i_unimp:
  unimp
  EXPECT(2, i_unimp, 0xc0001073, 80)
i_hartid:
  csrw mhartid, zero
  EXPECT(2, i_hartid, 0xf1401073, 81)
i_ebreak:
  ebreak
  EXPECT_PC(3, i_ebreak, 82)

  # 6. instruction fetches outside the fabric region
  li s10, REG_ID + 0x40
  jalr ra, 0(s10)
  EXPECT_FETCH(REG_ID + 0x40, 90)
  li s10, HOLE_HIGH + 0x80
  jalr ra, 0(s10)
  EXPECT_FETCH(HOLE_HIGH + 0x80, 91)
  .globl tb_xfetch_setup
  .globl tb_xfetch_setup_end
tb_xfetch_setup:
  li t0, SPM_NAPOT
  li t1, 0x9b000000
#ifdef TOP_SPIKE_REF
  csrw pmpaddr3, t0
  csrw pmpcfg0, t1
#else
  nop
  nop
#endif
tb_xfetch_setup_end:
  li s10, MIS_OWN
  jalr ra, 0(s10)
  EXPECT_FETCH(MIS_OWN, 92)
  li s10, MIS_OTHER + 4
  jalr ra, 0(s10)
  EXPECT_FETCH(MIS_OTHER + 4, 93)

  # the workload of top_prog.S, with the default trap handler again
  la t0, dl_trap_default
  csrw mtvec, t0
  call prog_main
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

# Records mcause, mepc, mtval. An instruction access fault returns to ra (the fault was taken
# at the jump target); an ecall from U mode returns to M mode; any other trap returns to the
# next instruction (every trapping instruction here is 32 bits).
  .balign 4
trap_handler:
  csrr t3, mcause
  csrr t4, mepc
  csrr t5, mtval
  sw t3, 0(s6)
  sw t4, 4(s6)
  sw t5, 8(s6)
  li t6, 1
  bne t3, t6, 1f
  csrw mepc, ra
  mret
1:
  li t6, 8
  bne t3, t6, 2f
  li t6, MSTATUS_MPP
  csrs mstatus, t6
2:
  addi t4, t4, 4
  csrw mepc, t4
  mret
  .option pop
