rtl/common/dl_ram_pkg.sv
rtl/common/dl_sync.sv
rtl/common/dl_rst_sync.sv
rtl/common/dl_clock_gate.sv
rtl/common/dl_fifo_sync.sv
rtl/common/dl_fifo_async.sv
rtl/common/dl_cdc_handshake.sv
rtl/common/dl_spill_reg.sv
rtl/common/dl_reg_rsp.sv
rtl/common/dl_onehot_to_bin.sv
rtl/common/dl_rr_arb.sv
rtl/common/dl_lzc.sv
rtl/common/dl_credit_counter.sv
rtl/common/dl_secded_enc.sv
rtl/common/dl_secded_dec.sv
rtl/common/dl_ram_1p_macro.sv
rtl/common/dl_ram_1p.sv
rtl/common/dl_ram_1r1w_macro.sv
rtl/common/dl_ram_1r1w.sv
