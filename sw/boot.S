/*
 * boot.S: start-up code of a Dunlin-CC core (RV32IMAC_Zicsr_Zifencei_Zba_Zbb, machine mode).
 *
 * A core starts at its boot address (cluster control BOOT_ADDR[i]) when the host sets its
 * FETCH_EN bit, and again after the redundancy unit clears it; _start is placed in section
 * .text.boot for the linker script to put there. Sequence:
 *   1. Reload: when this hart's SP register (symbol dl_hmr_sp_reg_base, weak: without
 *      split_lock.S the step is skipped) is not zero, the hart is a helper that left a group,
 *      or whose entry was aborted, or (bit 0 of the value set) a triple cleared for its
 *      software re-synchronization: dl_split_helper_restore (split_lock.S) or
 *      dl_resync_restore (resync.S, weak) reloads the saved state and returns into
 *      dl_trap_entry below, whose mret resumes the interrupted thread. This comes first: it is
 *      on the critical path of a group's exit.
 *   2. gp from __global_pointer$ (weak: 0 when the linker script defines none).
 *   3. mtvec to dl_trap_entry (direct mode).
 *   4. Stack: the scratchpad's top (its size read from cluster control CONFIG0 and CONFIG1)
 *      minus DL_BOOT_STACK_BYTES times mhartid. In a group every member has the main core's
 *      hart ID and therefore the main core's stack.
 *   5. main(0, 0); when it returns, the hart parks in a wfi loop with interrupts off.
 * The image loader provides .data and a zeroed .bss: this code copies and clears nothing, so
 * that no hart depends on another one's start-up. It does not write the registers first: a
 * group formed before startup needs reset code that does (out of reset the register files are
 * undefined, and the voters and checkers compare every field of an access, a load's
 * store-data field included, which carries the register that the load's rs2 field names).
 * Code added here moves split_lock.S's routines, and the exit's cold fetches with them: the
 * re-synchronization's dispatch is kept off the split-lock paths but for one test and branch.
 */
#include "dl_cluster_regs.h"

/* CSR instructions assemble under -march=rv32imac_zba_zbb too (Zicsr is part of the core's ISA). */
  .option arch, +zicsr

/* Stack bytes per hart; a multiple of 16 (the ABI's stack alignment). */
#ifndef DL_BOOT_STACK_BYTES
#define DL_BOOT_STACK_BYTES 512
#endif

/* Trap frame of dl_trap_entry: ra, t0-t6, a0-a7, mepc, mstatus, rounded up to 16 bytes. */
#define TRAP_FRAME_BYTES 80
#define TRAP_MEPC 64
#define TRAP_MSTATUS 68
/* mcause of the split-lock helper interrupt (platform interrupt IrqPlatHelper) and of the
 * software re-synchronization interrupt (IrqPlatRecovery), both platform interrupts (mcause
 * 0x8000_0010 and above). */
#define MCAUSE_HELPER (0x80000000 | DL_IRQ_PLAT_HELPER)
#define MCAUSE_RESYNC (0x80000000 | DL_IRQ_PLAT_RECOVERY_BIT)

  .weak __global_pointer$
  .weak dl_hmr_sp_reg_base
  .weak dl_split_helper_save
  .weak dl_resync_save
  .weak dl_resync_restore

  .section .text.boot, "ax"
  .globl _start
  .type _start, @function
_start:
  /* Nothing may use gp (linker relaxation) before it is set. */
  .option push
  .option norelax
  /* Split-lock reload first, the exit's critical path: a0 = this hart's SP register, a1 = the
   * SP it holds. */
  la t0, dl_hmr_sp_reg_base
  beqz t0, 1f
  csrr t1, mhartid
  sh2add a0, t1, t0
  lw a1, 0(a0)
  beqz a1, 1f
  /* bit 0: a frame of resync.S (split-lock frames are word aligned and untagged) */
  andi t2, a1, 1
  bnez t2, .Lresync_reload
  j dl_split_helper_restore
1:
  la gp, __global_pointer$
  .option pop
  la t0, dl_trap_entry
  csrw mtvec, t0

  /* Scratchpad bytes = banks << (log2 bank words + 2). */
  li t0, DL_CORE_CTRL_BASE
  lw t1, DL_CTRL_CONFIG0(t0)
  lw t2, DL_CTRL_CONFIG1(t0)
  srli t1, t1, DL_CTRL_CONFIG0_BANKS_SHIFT
  andi t1, t1, 0xFF
  srli t2, t2, DL_CTRL_CONFIG1_LOG2_BANK_WORDS_SHIFT
  addi t2, t2, 2
  sll t1, t1, t2
  li sp, DL_CORE_SPM_BASE
  add sp, sp, t1
  csrr t3, mhartid
  li t4, DL_BOOT_STACK_BYTES
  mul t4, t4, t3
  sub sp, sp, t4

  li a0, 0
  li a1, 0
  call main

  csrci mstatus, 8
2:
  wfi
  j 2b
  /* The software re-synchronization's reload; without resync.S a normal boot. */
.Lresync_reload:
  la t2, dl_resync_restore
  beqz t2, 1b
  jr t2
  .size _start, . - _start

/*
 * dl_trap_entry: machine trap vector. Saves the registers that a C function may change and the
 * trap CSRs, calls dl_trap_handler(mcause, mepc, mtval), resumes at the PC it returns. mstatus
 * is saved and restored so that a handler may enable interrupts. The split-lock helper
 * interrupt goes to dl_split_helper_save (split_lock.S) when it is linked, with a1 = mepc and
 * ra = the epilogue; it returns only through dl_split_helper_restore, after the helper left its
 * group, with a0 = mepc. The software re-synchronization interrupt goes the same way to
 * dl_resync_save (resync.S) and returns through dl_resync_restore after the group's clear.
 */
  .section .text, "ax"
  .globl dl_trap_entry
  .type dl_trap_entry, @function
  .balign 4
dl_trap_entry:
  addi sp, sp, -TRAP_FRAME_BYTES
  sw ra, 0(sp)
  sw t0, 4(sp)
  sw t1, 8(sp)
  sw t2, 12(sp)
  sw t3, 16(sp)
  sw t4, 20(sp)
  sw t5, 24(sp)
  sw t6, 28(sp)
  sw a0, 32(sp)
  sw a1, 36(sp)
  sw a2, 40(sp)
  sw a3, 44(sp)
  sw a4, 48(sp)
  sw a5, 52(sp)
  sw a6, 56(sp)
  sw a7, 60(sp)
  csrr a1, mepc
  sw a1, TRAP_MEPC(sp)
  csrr t0, mstatus
  sw t0, TRAP_MSTATUS(sp)
  csrr a0, mcause
  /* One compare on the common path: every platform interrupt goes to .Ltrap_platform. */
  li t1, MCAUSE_HELPER
  bgeu a0, t1, .Ltrap_platform
.Ltrap_call:
  csrr a2, mtval
  call dl_trap_handler
.Ltrap_return:
  lw t0, TRAP_MSTATUS(sp)
  csrw mepc, a0
  csrw mstatus, t0
  lw ra, 0(sp)
  lw t0, 4(sp)
  lw t1, 8(sp)
  lw t2, 12(sp)
  lw t3, 16(sp)
  lw t4, 20(sp)
  lw t5, 24(sp)
  lw t6, 28(sp)
  lw a0, 32(sp)
  lw a1, 36(sp)
  lw a2, 40(sp)
  lw a3, 44(sp)
  lw a4, 48(sp)
  lw a5, 52(sp)
  lw a6, 56(sp)
  lw a7, 60(sp)
  addi sp, sp, TRAP_FRAME_BYTES
  mret
  /* The helper interrupt: the save returns only through the reload, straight to the epilogue.
   * The software re-synchronization interrupt likewise, through dl_resync_restore. Other
   * platform interrupts go to the handler. */
.Ltrap_platform:
  bne a0, t1, .Ltrap_resync
  la t1, dl_split_helper_save
  beqz t1, .Ltrap_call
  la ra, .Ltrap_return
  jr t1
.Ltrap_resync:
  li t1, MCAUSE_RESYNC
  bne a0, t1, .Ltrap_call
  la t1, dl_resync_save
  beqz t1, .Ltrap_call
  la ra, .Ltrap_return
  jr t1
  .size dl_trap_entry, . - dl_trap_entry

/*
 * dl_trap_handler: default handler, replaced by the application's. A trap that no handler
 * serves parks the hart (returning would repeat a level-sensitive interrupt or the faulting
 * instruction at once).
 */
  .weak dl_trap_handler
  .type dl_trap_handler, @function
dl_trap_handler:
  csrci mstatus, 8
3:
  wfi
  j 3b
  .size dl_trap_handler, . - dl_trap_handler
