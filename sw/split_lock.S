/*
 * split_lock.S: the software side of the redundancy unit's split-lock state machines (Redundancy
 * unit, Split-lock): the main core's entry into and exit from a group, the helper's state save
 * when its helper interrupt comes, and the reload after it leaves the group.
 *
 * Entry (independent to dual or triple), on the main core k:
 *   int dl_split_enter(volatile uint32_t *mode_reg)
 * writes EN = 1 to PAIR_MODE[k] or TRIPLE_MODE[k] and sleeps in WFI until the group is active
 * (returns 0, now running as the group) or the request was rejected or the entry aborted
 * (returns 1, still independent). The unit sends the helper interrupt (mcause 0x8000_0010) to
 * every helper; boot.S's trap entry saves the caller-saved registers, mepc and mstatus in its
 * trap frame and jumps to dl_split_helper_save, which pushes the rest of the helper's state,
 * writes the frame's address to SP[hart ID], writes 0 to mie and sleeps in WFI. Once every member
 * sleeps with nothing outstanding the unit locks the group, clears every member and restores
 * the main core's state into all of them: they wake as the main core, after its WFI above.
 * Exit (grouped to independent), on the group:
 *   void dl_split_exit(volatile uint32_t *mode_reg)
 * writes EN = 0. The main core goes on; every helper is cleared and boots from its own boot
 * address, where boot.S finds SP[hart ID] non-zero and jumps to dl_split_helper_restore, which
 * reloads the frame, writes 0 to SP[hart ID] and returns into boot.S's trap entry as if
 * dl_split_helper_save had returned; the trap entry's epilogue reloads the caller-saved
 * registers, mepc and mstatus and its mret resumes the interrupted thread.
 *
 * The two frames together hold x1 .. x31 (sp is the frame's address) and mepc, mstatus,
 * mscratch, mie, mtvec, mcounteren and mcountinhibit, so the reload writes every register (which
 * makes the helper's backup set valid again). Not saved, kept as the group left them: mcause and
 * mtval (they report the last trap, here the helper interrupt, and the next trap overwrites
 * them), the counters and their event selectors, and the PMP registers unless DL_SPLIT_SAVE_PMP
 * is defined (pmpcfg0 .. 3, pmpaddr0 .. 15; about 100 cycles more on each side). A helper whose
 * PMP configuration differs from its main core's must be built with it.
 * Hazard: a clear that hits the reload between the zero store and the return loses the saved
 * thread (the next boot finds SP = 0); one before the zero store reboots into the same reload.
 */
#include "dl_cluster_regs.h"

/* CSR instructions assemble under -march=rv32imac_zba_zbb too (Zicsr is part of the core's ISA). */
  .option arch, +zicsr

#define OFF_RA 0
#define OFF_GP 4
#define OFF_TP 8
#define OFF_S(n) (12 + 4 * (n)) /* s0 .. s11 */
#define OFF_MEPC 60
#define OFF_MSCRATCH 64
#define OFF_MIE 68
#define OFF_MTVEC 72
#define OFF_MCOUNTEREN 76
#define OFF_MCOUNTINHIBIT 80
#ifdef DL_SPLIT_SAVE_PMP
#define OFF_PMPCFG 84 /* pmpcfg0 .. 3 */
#define OFF_PMPADDR 100 /* pmpaddr0 .. 15 */
#define FRAME_BYTES 176
#else
#define FRAME_BYTES 96
#endif

/* The SP register of hart 0; hart i's is 4 i bytes above. boot.S looks for this symbol. */
  .globl dl_hmr_sp_reg_base
  .set dl_hmr_sp_reg_base, DL_CORE_HMR_BASE + DL_HMR_SP_BASE

  .section .text, "ax"

/* int dl_split_enter(volatile uint32_t *mode_reg) */
  .globl dl_split_enter
  .type dl_split_enter, @function
dl_split_enter:
  li t0, DL_HMR_MODE_EN_MASK
  sw t0, 0(a0)
  /* The store has been answered: the register shows the request's outcome. After the lock
   * every member resumes at the instruction after the wfi, as the main core. */
1:
  lw t0, 0(a0)
  andi t1, t0, DL_HMR_MODE_ACTIVE_MASK
  bnez t1, 2f
  andi t1, t0, DL_HMR_MODE_SL_STATE_MASK
  beqz t1, 3f
  wfi
  j 1b
2:
  li a0, 0
  ret
3:
  li a0, 1
  ret
  .size dl_split_enter, . - dl_split_enter

/* void dl_split_exit(volatile uint32_t *mode_reg) */
  .globl dl_split_exit
  .type dl_split_exit, @function
dl_split_exit:
  sw zero, 0(a0)
  ret
  .size dl_split_exit, . - dl_split_exit

/*
 * dl_split_helper_save: entered by a call from boot.S's trap entry for the helper interrupt,
 * with the caller-saved registers, mepc and mstatus in its trap frame, ra pointing back into it
 * and a1 = mepc. Does not return: the helper sleeps until the lock (or, after an abort, until
 * the unit clears it).
 */
  .globl dl_split_helper_save
  .type dl_split_helper_save, @function
dl_split_helper_save:
  addi sp, sp, -FRAME_BYTES
  sw ra, OFF_RA(sp)
  sw gp, OFF_GP(sp)
  sw tp, OFF_TP(sp)
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  sw s\n, OFF_S(\n)(sp)
  .endr
  sw a1, OFF_MEPC(sp)
  csrr t0, mscratch
  csrr t1, mie
  csrr t2, mtvec
  csrr t3, mcounteren
  csrr t4, mcountinhibit
  sw t0, OFF_MSCRATCH(sp)
  sw t1, OFF_MIE(sp)
  sw t2, OFF_MTVEC(sp)
  sw t3, OFF_MCOUNTEREN(sp)
  sw t4, OFF_MCOUNTINHIBIT(sp)
#ifdef DL_SPLIT_SAVE_PMP
  .irp n, 0, 1, 2, 3
  csrr t0, pmpcfg\n
  sw t0, (OFF_PMPCFG + 4 * \n)(sp)
  .endr
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  csrr t0, pmpaddr\n
  sw t0, (OFF_PMPADDR + 4 * \n)(sp)
  .endr
#endif
  csrr t0, mhartid
  li t1, DL_CORE_HMR_BASE + DL_HMR_SP_BASE
  sh2add t1, t0, t1
  /* The frame is in memory before the SP register names it: the unit may lock from the next
   * cycle on, and the frame must outlive the group. */
  fence w, w
  sw sp, 0(t1)
  /* Nothing but the lock (or the clear after an abort) ends this sleep. */
  csrw mie, zero
1:
  wfi
  j 1b
  .size dl_split_helper_save, . - dl_split_helper_save

/*
 * void dl_split_helper_restore(volatile uint32_t *sp_reg, uint32_t saved_sp), from boot.S after
 * a clear, with interrupts off (mstatus.MIE = 0 after the clear). Returns to the saved ra with
 * a0 = the saved mepc, as boot.S's trap entry expects after dl_split_helper_save.
 */
  .globl dl_split_helper_restore
  .type dl_split_helper_restore, @function
dl_split_helper_restore:
  mv sp, a1
#ifdef DL_SPLIT_SAVE_PMP
  /* Addresses before configurations: a locked configuration would block its address. */
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  lw t0, (OFF_PMPADDR + 4 * \n)(sp)
  csrw pmpaddr\n, t0
  .endr
  .irp n, 0, 1, 2, 3
  lw t0, (OFF_PMPCFG + 4 * \n)(sp)
  csrw pmpcfg\n, t0
  .endr
#endif
  /* Every load ahead of the CSR writes, so that no write waits for its load. mie last among
   * them; mstatus.MIE stays 0 until the trap entry's mret. */
  lw t0, OFF_MTVEC(sp)
  lw t1, OFF_MCOUNTINHIBIT(sp)
  lw t2, OFF_MCOUNTEREN(sp)
  lw t3, OFF_MSCRATCH(sp)
  lw t4, OFF_MIE(sp)
  csrw mtvec, t0
  csrw mcountinhibit, t1
  csrw mcounteren, t2
  csrw mscratch, t3
  csrw mie, t4
  lw ra, OFF_RA(sp)
  lw gp, OFF_GP(sp)
  lw tp, OFF_TP(sp)
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  lw s\n, OFF_S(\n)(sp)
  .endr
  mv t1, a0
  lw a0, OFF_MEPC(sp)
  addi sp, sp, FRAME_BYTES
  /* In program order after every load of the frame: a clear before this store reboots into
   * the same reload. */
  sw zero, 0(t1)
  ret
  .size dl_split_helper_restore, . - dl_split_helper_restore
