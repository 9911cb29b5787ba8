# top_sl_kept: the kept registers of the split-lock test threads (top_sl_switch.S, top_sl_unit.S,
# top_exit_abort.S). s2 .. s11 hold constants of the core's own (0x20000 .. 0xB0000 plus
# CORE_ID) through the thread, which a helper's state save, clear and reload must keep.
# SL_KEPT_SET writes them; SL_KEPT_CHECK branches to its label when one differs (uses t0).

  .macro SL_KEPT_SET
  li s2, 0x20000 + CORE_ID
  li s3, 0x30000 + CORE_ID
  li s4, 0x40000 + CORE_ID
  li s5, 0x50000 + CORE_ID
  li s6, 0x60000 + CORE_ID
  li s7, 0x70000 + CORE_ID
  li s8, 0x80000 + CORE_ID
  li s9, 0x90000 + CORE_ID
  li s10, 0xA0000 + CORE_ID
  li s11, 0xB0000 + CORE_ID
  .endm

  .macro SL_KEPT_CHECK fail
  li t0, 0x20000 + CORE_ID
  bne s2, t0, \fail
  li t0, 0x30000 + CORE_ID
  bne s3, t0, \fail
  li t0, 0x40000 + CORE_ID
  bne s4, t0, \fail
  li t0, 0x50000 + CORE_ID
  bne s5, t0, \fail
  li t0, 0x60000 + CORE_ID
  bne s6, t0, \fail
  li t0, 0x70000 + CORE_ID
  bne s7, t0, \fail
  li t0, 0x80000 + CORE_ID
  bne s8, t0, \fail
  li t0, 0x90000 + CORE_ID
  bne s9, t0, \fail
  li t0, 0xA0000 + CORE_ID
  bne s10, t0, \fail
  li t0, 0xB0000 + CORE_ID
  bne s11, t0, \fail
  .endm
