# top_rec_wfi: top_rec_work.S followed by a sled of 1024 WFI instructions filling one 4 KiB page
# (tb_wfi_sled .. tb_wfi_sled_end): a restored PC whose bits 12 and up are the sled's and whose
# low bits are a multiple of 4 lands on a WFI. Never executed by a faithful run (Spike's trace
# does not reach it).
#include "top_rec_work.S"

  .section .text, "ax"
  .globl tb_wfi_sled
  .globl tb_wfi_sled_end
  .p2align 12
tb_wfi_sled:
  .rept 1024
  wfi
  .endr
tb_wfi_sled_end:
  j tb_wfi_sled
