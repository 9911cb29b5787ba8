// dl_common_lint: lint and elaboration top for the common cells. Preset selects the geometries:
// the RAM wrappers take the scratchpad bank of that configuration (a macro), a flop array and a
// two-port array of each kind; the FIFOs take a power-of-two and a non-power-of-two depth.
// Every port of every cell is a port of the wrapper. No logic, no latency.
module dl_common_lint #(
  parameter  int unsigned     Preset       = 0,
  localparam dl_pkg::dl_cfg_t Cfg          = dl_pkg::dl_cfg_preset(Preset),
  localparam int unsigned     BankAddrBits = $clog2(Cfg.BankWords)
) (
  // clocks, resets, scan test
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    clk_b_i,
  input  logic                    rst_b_ni,
  input  logic                    test_mode_i,
  // dl_sync
  input  logic                    sync_d_i,
  output logic                    sync_q_o,
  // dl_rst_sync
  output logic                    rst_sync_no,
  // dl_clock_gate
  input  logic                    cg_en_i,
  output logic                    cg_clk_o,
  // dl_fifo_sync, FallThrough 0
  input  logic                    fifo_flush_i,
  input  logic                    fifo_push_valid_i,
  output logic                    fifo_push_ready_o,
  input  logic [             7:0] fifo_push_data_i,
  output logic                    fifo_pop_valid_o,
  input  logic                    fifo_pop_ready_i,
  output logic [             7:0] fifo_pop_data_o,
  output logic [             2:0] fifo_usage_o,
  // dl_fifo_sync, FallThrough 1
  input  logic                    fifo_ft_flush_i,
  input  logic                    fifo_ft_push_valid_i,
  output logic                    fifo_ft_push_ready_o,
  input  logic [             7:0] fifo_ft_push_data_i,
  output logic                    fifo_ft_pop_valid_o,
  input  logic                    fifo_ft_pop_ready_i,
  output logic [             7:0] fifo_ft_pop_data_o,
  output logic [             1:0] fifo_ft_usage_o,
  // dl_fifo_async, clk_i to clk_b_i
  input  logic                    afifo_src_valid_i,
  output logic                    afifo_src_ready_o,
  input  logic [            15:0] afifo_src_data_i,
  output logic                    afifo_dst_valid_o,
  input  logic                    afifo_dst_ready_i,
  output logic [            15:0] afifo_dst_data_o,
  // dl_cdc_handshake, clk_b_i to clk_i
  input  logic                    cdc_src_valid_i,
  output logic                    cdc_src_ready_o,
  input  logic [            15:0] cdc_src_data_i,
  output logic                    cdc_dst_valid_o,
  input  logic                    cdc_dst_ready_i,
  output logic [            15:0] cdc_dst_data_o,
  // dl_spill_reg
  input  logic                    spill_valid_i,
  output logic                    spill_ready_o,
  input  logic [             7:0] spill_data_i,
  output logic                    spill_valid_o,
  input  logic                    spill_ready_i,
  output logic [             7:0] spill_data_o,
  // dl_onehot_to_bin
  input  logic [             5:0] oh_onehot_i,
  output logic [             2:0] oh_bin_o,
  // dl_rr_arb
  input  logic [             4:0] arb_req_i,
  input  logic                    arb_ready_i,
  output logic [             4:0] arb_gnt_o,
  output logic [             2:0] arb_gnt_idx_o,
  output logic                    arb_valid_o,
  // dl_lzc, leading and trailing
  input  logic [            31:0] lzc_in_i,
  output logic [             4:0] lzc_lead_cnt_o,
  output logic                    lzc_lead_empty_o,
  output logic [             4:0] lzc_trail_cnt_o,
  output logic                    lzc_trail_empty_o,
  // dl_credit_counter
  input  logic                    credit_take_i,
  input  logic                    credit_give_i,
  output logic [             2:0] credit_credits_o,
  output logic                    credit_available_o,
  output logic                    credit_full_o,
  // dl_secded_enc and dl_secded_dec
  input  logic [            31:0] secded_data_i,
  output logic [            38:0] secded_codeword_o,
  input  logic [            38:0] secded_codeword_i,
  output logic [            31:0] secded_data_o,
  output logic [             6:0] secded_syndrome_o,
  output logic                    secded_single_error_o,
  output logic                    secded_double_error_o,
  // dl_ram_1p, scratchpad bank geometry (macro)
  input  logic                    bank_req_i,
  input  logic                    bank_we_i,
  input  logic [BankAddrBits-1:0] bank_addr_i,
  input  logic [            31:0] bank_wdata_i,
  output logic [            31:0] bank_rdata_o,
  // dl_ram_1p, 64x32 (flops)
  input  logic                    flop_req_i,
  input  logic                    flop_we_i,
  input  logic [             5:0] flop_addr_i,
  input  logic [            31:0] flop_wdata_i,
  output logic [            31:0] flop_rdata_o,
  // dl_ram_1r1w, 128x64 (macro)
  input  logic                    rf_wr_en_i,
  input  logic [             6:0] rf_wr_addr_i,
  input  logic [            63:0] rf_wr_data_i,
  input  logic                    rf_rd_en_i,
  input  logic [             6:0] rf_rd_addr_i,
  output logic [            63:0] rf_rd_data_o,
  // dl_ram_1r1w, 32x32 (flops)
  input  logic                    rff_wr_en_i,
  input  logic [             4:0] rff_wr_addr_i,
  input  logic [            31:0] rff_wr_data_i,
  input  logic                    rff_rd_en_i,
  input  logic [             4:0] rff_rd_addr_i,
  output logic [            31:0] rff_rd_data_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_common_lint: invalid configuration");
  end

  dl_sync u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (sync_d_i),
    .q_o   (sync_q_o)
  );

  dl_rst_sync u_rst_sync (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (rst_sync_no)
  );

  dl_clock_gate u_clock_gate (
    .clk_i    (clk_i),
    .en_i     (cg_en_i),
    .test_en_i(test_mode_i),
    .clk_o    (cg_clk_o)
  );

  dl_fifo_sync #(
    .data_t     (logic [7:0]),
    .Depth      (4),
    .FallThrough(1'b0)
  ) u_fifo_sync (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (fifo_flush_i),
    .push_valid_i(fifo_push_valid_i),
    .push_ready_o(fifo_push_ready_o),
    .push_data_i (fifo_push_data_i),
    .pop_valid_o (fifo_pop_valid_o),
    .pop_ready_i (fifo_pop_ready_i),
    .pop_data_o  (fifo_pop_data_o),
    .usage_o     (fifo_usage_o)
  );

  dl_fifo_sync #(
    .data_t     (logic [7:0]),
    .Depth      (3),
    .FallThrough(1'b1)
  ) u_fifo_sync_ft (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (fifo_ft_flush_i),
    .push_valid_i(fifo_ft_push_valid_i),
    .push_ready_o(fifo_ft_push_ready_o),
    .push_data_i (fifo_ft_push_data_i),
    .pop_valid_o (fifo_ft_pop_valid_o),
    .pop_ready_i (fifo_ft_pop_ready_i),
    .pop_data_o  (fifo_ft_pop_data_o),
    .usage_o     (fifo_ft_usage_o)
  );

  dl_fifo_async #(
    .data_t    (logic [15:0]),
    .DepthLog2 (3),
    .SyncStages(2)
  ) u_fifo_async (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_valid_i(afifo_src_valid_i),
    .src_ready_o(afifo_src_ready_o),
    .src_data_i (afifo_src_data_i),
    .dst_clk_i  (clk_b_i),
    .dst_rst_ni (rst_b_ni),
    .dst_valid_o(afifo_dst_valid_o),
    .dst_ready_i(afifo_dst_ready_i),
    .dst_data_o (afifo_dst_data_o)
  );

  dl_cdc_handshake #(
    .data_t    (logic [15:0]),
    .SyncStages(2)
  ) u_cdc_handshake (
    .src_clk_i  (clk_b_i),
    .src_rst_ni (rst_b_ni),
    .src_valid_i(cdc_src_valid_i),
    .src_ready_o(cdc_src_ready_o),
    .src_data_i (cdc_src_data_i),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_valid_o(cdc_dst_valid_o),
    .dst_ready_i(cdc_dst_ready_i),
    .dst_data_o (cdc_dst_data_o)
  );

  dl_spill_reg #(
    .data_t(logic [7:0]),
    .Bypass(1'b0)
  ) u_spill_reg (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(spill_valid_i),
    .ready_o(spill_ready_o),
    .data_i (spill_data_i),
    .valid_o(spill_valid_o),
    .ready_i(spill_ready_i),
    .data_o (spill_data_o)
  );

  dl_onehot_to_bin #(
    .Width(6)
  ) u_onehot_to_bin (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .onehot_i(oh_onehot_i),
    .bin_o   (oh_bin_o)
  );

  dl_rr_arb #(
    .NumReq   (5),
    .LockGrant(1'b1)
  ) u_rr_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arb_req_i),
    .ready_i  (arb_ready_i),
    .gnt_o    (arb_gnt_o),
    .gnt_idx_o(arb_gnt_idx_o),
    .valid_o  (arb_valid_o)
  );

  dl_lzc #(
    .Width(32),
    .Mode (1'b1)
  ) u_lzc_lead (
    .in_i   (lzc_in_i),
    .cnt_o  (lzc_lead_cnt_o),
    .empty_o(lzc_lead_empty_o)
  );

  dl_lzc #(
    .Width(32),
    .Mode (1'b0)
  ) u_lzc_trail (
    .in_i   (lzc_in_i),
    .cnt_o  (lzc_trail_cnt_o),
    .empty_o(lzc_trail_empty_o)
  );

  dl_credit_counter #(
    .MaxCredits (4),
    .InitCredits(4)
  ) u_credit_counter (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .take_i     (credit_take_i),
    .give_i     (credit_give_i),
    .credits_o  (credit_credits_o),
    .available_o(credit_available_o),
    .full_o     (credit_full_o)
  );

  dl_secded_enc u_secded_enc (
    .data_i    (secded_data_i),
    .codeword_o(secded_codeword_o)
  );

  dl_secded_dec u_secded_dec (
    .codeword_i    (secded_codeword_i),
    .data_o        (secded_data_o),
    .syndrome_o    (secded_syndrome_o),
    .single_error_o(secded_single_error_o),
    .double_error_o(secded_double_error_o)
  );

  dl_ram_1p #(
    .Words(Cfg.BankWords),
    .Width(32)
  ) u_ram_bank (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (bank_req_i),
    .we_i   (bank_we_i),
    .addr_i (bank_addr_i),
    .wdata_i(bank_wdata_i),
    .rdata_o(bank_rdata_o)
  );

  dl_ram_1p #(
    .Words(64),
    .Width(32)
  ) u_ram_flop (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (flop_req_i),
    .we_i   (flop_we_i),
    .addr_i (flop_addr_i),
    .wdata_i(flop_wdata_i),
    .rdata_o(flop_rdata_o)
  );

  dl_ram_1r1w #(
    .Words(128),
    .Width(64)
  ) u_ram_regfile (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_en_i  (rf_wr_en_i),
    .wr_addr_i(rf_wr_addr_i),
    .wr_data_i(rf_wr_data_i),
    .rd_en_i  (rf_rd_en_i),
    .rd_addr_i(rf_rd_addr_i),
    .rd_data_o(rf_rd_data_o)
  );

  dl_ram_1r1w #(
    .Words(32),
    .Width(32)
  ) u_ram_regfile_flop (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_en_i  (rff_wr_en_i),
    .wr_addr_i(rff_wr_addr_i),
    .wr_data_i(rff_wr_data_i),
    .rd_en_i  (rff_rd_en_i),
    .rd_addr_i(rff_rd_addr_i),
    .rd_data_o(rff_rd_data_o)
  );

endmodule
