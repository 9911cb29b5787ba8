/*
 * resync.S: the software re-synchronization of a triple (Rapid recovery unit, Sequence
 * controller, uncorrectable word; Redundancy unit, Software re-synchronization of a triple),
 * after the reference paper's software recovery: the voted copy unloads its state to memory,
 * the unit clears every member, and the members reload that state together.
 *
 * When a recovery check finds an uncorrectable backup word in a triple whose majority still
 * runs, the recovery unit raises the software re-synchronization interrupt of the group's main
 * logical core (platform interrupt DL_IRQ_PLAT_RECOVERY_BIT, mcause 0x8000_0011) and lets the
 * majority run on. boot.S's trap entry saves the caller-saved registers, mepc and mstatus in
 * its trap frame and jumps to dl_resync_save, which pushes the rest of the state (every other
 * register and every writable machine CSR of the backup set: the trap CSRs, the counters and
 * their event selectors, the PMP registers), writes the frame's address with bit 0 set to
 * SP[hart ID] (in a group the main core's ID), writes 0 to mie and sleeps in WFI. Bit 0 marks
 * the frame as this routine's (frames are word aligned; split_lock.S writes its helper frames
 * untagged). Once the group sleeps with nothing outstanding the unit clears every member; they
 * boot together from the main core's boot address, boot.S finds SP[hart ID] non-zero with bit
 * 0 set and jumps to dl_resync_restore, which reloads every CSR of the frame, the registers,
 * mepc and mstatus, writes 0 to SP[hart ID] (which ends the recovery; nothing that differs
 * between the members may be left for later) and returns into the trap entry's epilogue; its
 * mret resumes the interrupted thread in lockstep on every member.
 *
 * The application enables the interrupt (mie bit DL_IRQ_PLAT_RECOVERY_BIT and mstatus.MIE)
 * while it runs in a triple, and keeps a stack that the clear does not touch (the scratchpad):
 * both frames (80 + RESYNC_FRAME_BYTES bytes) go below the interrupted stack pointer.
 * Not reloaded: mcause and mtval are the frame's values (the interrupt's own cause, as any trap
 * leaves them); mip (pending bits are inputs); minstret and the cycle counter go on from the
 * reloaded values, plus the instructions and cycles of the reload itself.
 * Hazard: a clear during the reload before the zero store reboots into the same reload (the
 * frame is still named); none is expected, since the unit clears only once per recovery.
 */
#include "dl_cluster_regs.h"

/* CSR instructions assemble under -march=rv32imac_zba_zbb too (Zicsr is part of the core's ISA). */
  .option arch, +zicsr

/* Counters mhpmcounter3 .. and selectors mhpmevent3 .. of the backup set (both presets have 8;
 * the CSRs of absent counters read 0 and ignore writes), PMP registers of the largest
 * configuration (absent regions read 0 and ignore writes). */
#define RS_HPM 8
/* CSR numbers of mhpmcounter3, mhpmcounter3h, mhpmevent3 (the privileged specification). */
#define CSR_MHPMCOUNTER3 0xB03
#define CSR_MHPMCOUNTER3H 0xB83
#define CSR_MHPMEVENT3 0x323
#define RS_PMPCFG 4
#define RS_PMPADDR 16

/* mstatus in boot.S's trap frame, which lies just above this routine's frame. */
#define TRAP_MSTATUS 68

#define RS_RA 0
#define RS_GP 4
#define RS_TP 8
#define RS_S(n) (12 + 4 * (n)) /* s0 .. s11 */
#define RS_MEPC 60
#define RS_MSCRATCH 64
#define RS_MIE 68
#define RS_MTVEC 72
#define RS_MCOUNTEREN 76
#define RS_MCOUNTINHIBIT 80
#define RS_MCAUSE 84
#define RS_MTVAL 88
#define RS_MCYCLE 92
#define RS_MCYCLEH 96
#define RS_MINSTRET 100
#define RS_MINSTRETH 104
#define RS_HPM_LO 108                      /* mhpmcounter3 .. 10 */
#define RS_HPM_HI (RS_HPM_LO + 4 * RS_HPM) /* mhpmcounter3h .. 10h */
#define RS_EVENT (RS_HPM_HI + 4 * RS_HPM)  /* mhpmevent3 .. 10 */
#define RS_PMPCFG_OFF (RS_EVENT + 4 * RS_HPM)
#define RS_PMPADDR_OFF (RS_PMPCFG_OFF + 4 * RS_PMPCFG)
#define RS_END (RS_PMPADDR_OFF + 4 * RS_PMPADDR)
/* Rounded up to the ABI's 16-byte stack alignment. */
#define RESYNC_FRAME_BYTES ((RS_END + 15) & ~15)

  .section .text, "ax"

/*
 * dl_resync_save: entered by a jump from boot.S's trap entry for the re-synchronization
 * interrupt, with the caller-saved registers, mepc and mstatus in its trap frame, ra pointing
 * at the trap entry's epilogue and a1 = mepc. Does not return: the group sleeps until the
 * recovery unit clears it.
 */
  .globl dl_resync_save
  .type dl_resync_save, @function
dl_resync_save:
  addi sp, sp, -RESYNC_FRAME_BYTES
  sw ra, RS_RA(sp)
  sw gp, RS_GP(sp)
  sw tp, RS_TP(sp)
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  sw s\n, RS_S(\n)(sp)
  .endr
  sw a1, RS_MEPC(sp)
  csrr t0, mscratch
  csrr t1, mie
  csrr t2, mtvec
  csrr t3, mcounteren
  csrr t4, mcountinhibit
  csrr t5, mcause
  csrr t6, mtval
  sw t0, RS_MSCRATCH(sp)
  sw t1, RS_MIE(sp)
  sw t2, RS_MTVEC(sp)
  sw t3, RS_MCOUNTEREN(sp)
  sw t4, RS_MCOUNTINHIBIT(sp)
  sw t5, RS_MCAUSE(sp)
  sw t6, RS_MTVAL(sp)
  csrr t0, mcycle
  csrr t1, mcycleh
  csrr t2, minstret
  csrr t3, minstreth
  sw t0, RS_MCYCLE(sp)
  sw t1, RS_MCYCLEH(sp)
  sw t2, RS_MINSTRET(sp)
  sw t3, RS_MINSTRETH(sp)
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7
  csrr t0, CSR_MHPMCOUNTER3 + \n
  csrr t1, CSR_MHPMCOUNTER3H + \n
  csrr t2, CSR_MHPMEVENT3 + \n
  sw t0, (RS_HPM_LO + 4 * \n)(sp)
  sw t1, (RS_HPM_HI + 4 * \n)(sp)
  sw t2, (RS_EVENT + 4 * \n)(sp)
  .endr
  .irp n, 0, 1, 2, 3
  csrr t0, pmpcfg\n
  sw t0, (RS_PMPCFG_OFF + 4 * \n)(sp)
  .endr
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  csrr t0, pmpaddr\n
  sw t0, (RS_PMPADDR_OFF + 4 * \n)(sp)
  .endr
  csrr t0, mhartid
  li t1, DL_CORE_HMR_BASE + DL_HMR_SP_BASE
  sh2add t1, t0, t1
  ori t2, sp, 1
  /* The frame is in memory before the SP register names it: the unit clears the group once it
   * sleeps after this write, and the frame must outlive the clear. */
  fence w, w
  sw t2, 0(t1)
  /* Nothing but the clear ends this sleep. */
  csrw mie, zero
1:
  wfi
  j 1b
  .size dl_resync_save, . - dl_resync_save

/*
 * dl_resync_restore(volatile uint32_t *sp_reg, uint32_t tagged_sp): from boot.S after the
 * clear, on every member at once, with interrupts masked by the recovery unit until the zero
 * store to SP (the clear keeps the CSRs: the majority's mstatus.MIE is 0 in its trap, the
 * outvoted member's may be 1 until the mstatus write below). Returns to the saved ra (the trap entry's epilogue) with a0 = the saved mepc, as boot.S's
 * trap entry expects.
 */
  .globl dl_resync_restore
  .type dl_resync_restore, @function
dl_resync_restore:
  /* The clear does not reset the register files, and the outvoted member's differs from the
   * majority's; a load's request carries the register that its rs2 field names as store data,
   * which the voter compares. Every register but the two arguments is written first, so that
   * no access of the reload differs between the members. */
  .irp r, 1, 3, 4, 5, 6, 7, 8, 9, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27
  li x\r, 0
  .endr
  .irp r, 28, 29, 30, 31
  li x\r, 0
  .endr
  andi sp, a1, -2
  /* Addresses before configurations: a locked configuration would block its address. */
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  lw t0, (RS_PMPADDR_OFF + 4 * \n)(sp)
  csrw pmpaddr\n, t0
  .endr
  .irp n, 0, 1, 2, 3
  lw t0, (RS_PMPCFG_OFF + 4 * \n)(sp)
  csrw pmpcfg\n, t0
  .endr
  /* The selectors and the inhibit bits before the counters they govern. */
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7
  lw t0, (RS_EVENT + 4 * \n)(sp)
  csrw CSR_MHPMEVENT3 + \n, t0
  .endr
  lw t0, RS_MCOUNTINHIBIT(sp)
  csrw mcountinhibit, t0
  /* Each 64-bit counter: low word 0, high word, low word, so that no carry lands in the high
   * word between the two writes. */
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7
  lw t0, (RS_HPM_LO + 4 * \n)(sp)
  lw t1, (RS_HPM_HI + 4 * \n)(sp)
  csrw CSR_MHPMCOUNTER3 + \n, zero
  csrw CSR_MHPMCOUNTER3H + \n, t1
  csrw CSR_MHPMCOUNTER3 + \n, t0
  .endr
  lw t0, RS_MINSTRET(sp)
  lw t1, RS_MINSTRETH(sp)
  csrw minstret, zero
  csrw minstreth, t1
  csrw minstret, t0
  lw t0, RS_MCYCLE(sp)
  lw t1, RS_MCYCLEH(sp)
  csrw mcycle, zero
  csrw mcycleh, t1
  csrw mcycle, t0
  /* Every load ahead of the CSR writes, so that no write waits for its load. mie last;
   * mstatus.MIE stays 0 until the trap entry's mret. */
  lw t0, RS_MTVEC(sp)
  lw t1, RS_MCOUNTEREN(sp)
  lw t2, RS_MSCRATCH(sp)
  lw t3, RS_MCAUSE(sp)
  lw t4, RS_MTVAL(sp)
  lw t5, RS_MIE(sp)
  csrw mtvec, t0
  csrw mcounteren, t1
  csrw mscratch, t2
  csrw mcause, t3
  csrw mtval, t4
  csrw mie, t5
  lw ra, RS_RA(sp)
  lw gp, RS_GP(sp)
  lw tp, RS_TP(sp)
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  lw s\n, RS_S(\n)(sp)
  .endr
  mv t1, a0
  lw a0, RS_MEPC(sp)
  addi sp, sp, RESYNC_FRAME_BYTES
  /* mepc and mstatus as the trap entry's epilogue will write them (the trap frame is at sp
   * now): the outvoted member never took the interrupt, so its own differ, and the store below
   * ends the recovery (OUTVOTED cleared), after which a member that still differs is outvoted
   * again. mstatus.MIE stays 0 until the epilogue's mret. */
  lw t2, TRAP_MSTATUS(sp)
  csrw mepc, a0
  csrw mstatus, t2
  /* In program order after every load of the frame and every state write: this store ends the
   * recovery. */
  sw zero, 0(t1)
  ret
  .size dl_resync_restore, . - dl_resync_restore
