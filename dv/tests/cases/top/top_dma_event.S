# top_dma_event: core 0 programs the DMA through its own staging registers and sleeps until the
# descriptor's completion event wakes it (DMA document, Registers and the software view; event
# unit document, Event buffers and masks), then the workload of top_prog.S. Built with the
# macros of top_prog.S, and with TOP_BOARD_MGMT at the board-mgmt configuration.
#   tb_dma_wait: stages a 1D descriptor (fabric source DMA_EV_SRC, DMA_EV_LEN bytes into the
#   scratchpad at DMA_EV_DST), enables event line 8 (channel 0's completion) in the core's own
#   event mask through the alias page, pushes it on channel 0 with tag DMA_EV_TAG, then blocks on
#   its own EV_WAIT (a retry value is read again) and reads CH_DONE_HEAD and pops it. Spike has
#   neither device: its reference build (TOP_SPIKE_REF) puts the expected values into the same
#   registers instead; both builds of the routine have the same size and leave the same
#   registers, and the test bench compares nothing between tb_dma_wait and tb_dma_wait_end.
#   The checks of the values follow the routine and are compared with Spike.
# Exit code: 61 the event value, 62 the completion entry, or top_prog.S's.
#include "dl_test.h"

#define main prog_main
#include "top_prog.S"
#undef main

#define DMA_BASE      (PERIPH_BASE + 0x6000)
#define ALIAS_EVENT   (PERIPH_BASE + 0xF000)
#define DMA_EV_SRC    0x80100100
#ifdef TOP_BOARD_MGMT
#define DMA_EV_DST    0x10000F00
#define DMA_EV_LEN    256
#else
#define DMA_EV_DST    0x1001E000
#define DMA_EV_LEN    4096
#endif
#define DMA_EV_TAG    0x5A3C
#define EV_LINE_DMA0  (1 << 8)
#define DONE_OK       ((DMA_EV_TAG << 16) | 1)
#define RETRY         0xFFFFFFFF

  .section .text, "ax"
  .option push
  .option norvc
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
#if CORE_ID == 0
  call tb_dma_wait
  CHECK(a0, EV_LINE_DMA0, 61)
  CHECK(a1, DONE_OK, 62)
#endif
  call prog_main
  lw ra, 12(sp)
  addi sp, sp, 16
  ret

# The DMA descriptor and the wait for its event; its size is fixed so that both builds have the
# same layout.
  .balign 32
  .globl tb_dma_wait
  .globl tb_dma_wait_end
tb_dma_wait:
#ifdef TOP_SPIKE_REF
  li a0, EV_LINE_DMA0
  li a1, DONE_OK
#else
  li t0, DMA_BASE
  li t1, DMA_EV_SRC
  sw t1, 0x010(t0)
  li t1, DMA_EV_DST
  sw t1, 0x014(t0)
  li t1, DMA_EV_LEN
  sw t1, 0x018(t0)
  li t1, 1
  sw t1, 0x01C(t0)
  sw zero, 0x020(t0)
  sw zero, 0x024(t0)
  li t2, ALIAS_EVENT
  li t1, EV_LINE_DMA0
  sw t1, 0x000(t2)
  li t1, DMA_EV_TAG
  sw t1, 0x104(t0)
1:
  lw a0, 0x00C(t2)
  li t1, RETRY
  beq a0, t1, 1b
  lw a1, 0x110(t0)
  li t1, 1
  sw t1, 0x114(t0)
#endif
  li t0, 0
  li t1, 0
  li t2, 0
  ret
  .org tb_dma_wait + 128
tb_dma_wait_end:
  .option pop
