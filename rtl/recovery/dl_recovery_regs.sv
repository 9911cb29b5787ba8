// dl_recovery_regs: register target of the rapid recovery unit (page PageRecovery).
// Identification and configuration, the policy bit DEFER_TRIPLE, interrupt enables, per group
// slot the sequence state, the cause of the last sequence with a completed-sequence count, the
// saturating counts of corrected and uncorrectable backup words, the RESYNC request and the
// RW1C STATUS bits DONE and UNCORR. Register map in the rapid recovery unit document.
// Register port: request valid/ready, response valid/ready. A request is accepted when no
// response is waiting (or the waiting one leaves this cycle); its response follows one cycle
// later. Writes take effect in the cycle after acceptance (resync_o is a registered pulse).
// Offsets outside the map, and arrays of absent group slots, answer err; writes to read-only
// registers are ignored; try_only is ignored. irq_host_o is registered.
module dl_recovery_regs #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  type             req_t      = dl_pkg::dl_reg_req_t,
  parameter  type             rsp_t      = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     GroupSlots = dl_pkg::dl_group_slots(Cfg),
  localparam int unsigned     CntBits    = $clog2(dl_recovery_pkg::CheckLanes + 1),
  localparam int unsigned     EntryBits  = $clog2(Cfg.ReplayEntries + 1)
) (
  // clock and reset
  input logic clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  // register target port
  input logic req_valid_i,
  output logic req_ready_o,
  input req_t req_i,
  output logic rsp_valid_o,
  input logic rsp_ready_i,
  output rsp_t rsp_o,
  // controls
  output logic defer_triple_o,
  output logic [GroupSlots-1:0] resync_o,
  // status per group slot
  input dl_recovery_pkg::rec_state_e [GroupSlots-1:0] state_i,
  input logic [GroupSlots-1:0] replaying_i,
  input logic [GroupSlots-1:0][EntryBits-1:0] entries_i,
  input logic [GroupSlots-1:0][dl_recovery_pkg::RestartBits-1:0] restarts_i,
  input logic [GroupSlots-1:0] sw_recovery_i,
  input dl_pkg::dl_fault_e [GroupSlots-1:0] cause_i,
  input logic [GroupSlots-1:0] cause_lock_i,
  input logic [GroupSlots-1:0] done_i,
  input logic [GroupSlots-1:0] uncorr_found_i,
  // check results per beat (words of the beat corrected / uncorrectable)
  input logic [GroupSlots-1:0] check_valid_i,
  input logic [GroupSlots-1:0][CntBits-1:0] check_corr_i,
  input logic [GroupSlots-1:0][CntBits-1:0] check_uncorr_i,
  // host interrupt
  output logic irq_host_o
);

  import dl_recovery_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_recovery_regs: invalid configuration");
  end
  if (GroupSlots > 4) begin : gen_slots_check
    $fatal(1, "dl_recovery_regs: the register map holds four group slots per array");
  end

  localparam int unsigned DoneBits = 16;

  // ---------------------------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------------------------

  logic        accept;
  logic        do_write;
  logic        write_byte0;
  logic [11:0] word_offset;

  assign do_write    = accept && req_i.we;
  assign write_byte0 = do_write && req_i.be[0];
  assign word_offset = {req_i.offset[11:2], 2'b00};

  // No register here blocks, and byte offsets inside a word select nothing.
  logic unused_req_bits;
  assign unused_req_bits = ^{req_i.try_only, req_i.offset[1:0]};

  logic [GroupSlots-1:0] hit_state;
  logic [GroupSlots-1:0] hit_cause;
  logic [GroupSlots-1:0] hit_corr;
  logic [GroupSlots-1:0] hit_uncorr;

  always_comb begin : proc_hit
    for (int g = 0; g < GroupSlots; g++) begin
      hit_state[g]  = word_offset == OffGroupState0 + 12'(4 * g);
      hit_cause[g]  = word_offset == OffGroupCause0 + 12'(4 * g);
      hit_corr[g]   = word_offset == OffCorrCount0 + 12'(4 * g);
      hit_uncorr[g] = word_offset == OffUncorrCount0 + 12'(4 * g);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Policy, interrupt enables, RESYNC
  // ---------------------------------------------------------------------------------------------

  logic                  defer_triple_q;
  logic                  irq_en_uncorr_q;
  logic                  irq_en_done_q;
  logic [GroupSlots-1:0] resync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_controls
    if (!rst_ni) begin
      defer_triple_q  <= 1'b0;
      irq_en_uncorr_q <= 1'b0;
      irq_en_done_q   <= 1'b0;
      resync_q        <= '0;
    end else begin
      if (write_byte0 && (word_offset == OffPolicy)) begin
        defer_triple_q <= req_i.wdata[PolicyDeferTripleBit];
      end
      if (write_byte0 && (word_offset == OffIrqEnable)) begin
        irq_en_uncorr_q <= req_i.wdata[IrqEnUncorrBit];
        irq_en_done_q   <= req_i.wdata[IrqEnDoneBit];
      end
      resync_q <= (write_byte0 && (word_offset == OffResync)) ? req_i.wdata[GroupSlots-1:0] : '0;
    end
  end

  assign defer_triple_o = defer_triple_q;
  assign resync_o       = resync_q;

  // ---------------------------------------------------------------------------------------------
  // Per group slot: counters, completed sequences, STATUS
  // ---------------------------------------------------------------------------------------------

  logic [GroupSlots-1:0][CountBits-1:0] corr_count_q;
  logic [GroupSlots-1:0][CountBits-1:0] uncorr_count_q;
  logic [GroupSlots-1:0][ DoneBits-1:0] done_count_q;
  logic [GroupSlots-1:0]                status_done_q;
  logic [GroupSlots-1:0]                status_uncorr_q;

  // Saturating add of a beat's count.
  function automatic logic [CountBits-1:0] sat_add(logic [CountBits-1:0] count,
                                                   logic [CntBits-1:0] add);
    logic [CountBits:0] sum;
    sum = {1'b0, count} + (CountBits + 1)'(add);
    return sum[CountBits] ? '1 : sum[CountBits-1:0];
  endfunction

  for (genvar g = 0; g < GroupSlots; g++) begin : gen_group
    logic clear_corr;
    logic clear_uncorr;
    logic clear_done;
    logic clear_status_uncorr;

    assign clear_corr = do_write && hit_corr[g];
    assign clear_uncorr = do_write && hit_uncorr[g];
    assign clear_done = write_byte0 && (word_offset == OffStatus) && req_i.wdata[StatusDoneLsb+g];
    assign clear_status_uncorr = do_write && req_i.be[1] && (word_offset == OffStatus)
                              && req_i.wdata[StatusUncorrLsb+g];

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_counts
      if (!rst_ni) begin
        corr_count_q[g]    <= '0;
        uncorr_count_q[g]  <= '0;
        done_count_q[g]    <= '0;
        status_done_q[g]   <= 1'b0;
        status_uncorr_q[g] <= 1'b0;
      end else begin
        if (clear_corr) begin
          corr_count_q[g] <= '0;
        end else if (check_valid_i[g]) begin
          corr_count_q[g] <= sat_add(corr_count_q[g], check_corr_i[g]);
        end
        if (clear_uncorr) begin
          uncorr_count_q[g] <= '0;
        end else if (check_valid_i[g]) begin
          uncorr_count_q[g] <= sat_add(uncorr_count_q[g], check_uncorr_i[g]);
        end
        if (done_i[g]) begin
          done_count_q[g] <= done_count_q[g] + 1'b1;
        end
        // An event in the clearing cycle sets the bit again.
        status_done_q[g]   <= done_i[g] || (status_done_q[g] && !clear_done);
        status_uncorr_q[g] <= uncorr_found_i[g] || (status_uncorr_q[g] && !clear_status_uncorr);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Host interrupt (registered)
  // ---------------------------------------------------------------------------------------------

  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_irq
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= ((|status_uncorr_q) && irq_en_uncorr_q) || ((|status_done_q) && irq_en_done_q);
    end
  end

  assign irq_host_o = irq_q;

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------

  logic [31:0] read_data;
  logic        read_ok;
  logic [31:0] config_word;
  logic [31:0] status_word;

  always_comb begin : proc_words
    config_word        = '0;
    config_word[3:0]   = 4'(GroupSlots);
    config_word[7:4]   = 4'(Cfg.ReplayEntries);
    config_word[15:8]  = 8'(BackupWords);
    config_word[20:16] = 5'(CheckLanes);
    config_word[27:24] = 4'(CheckBeats);
    status_word        = '0;
    for (int g = 0; g < GroupSlots; g++) begin
      status_word[StatusDoneLsb+g]   = status_done_q[g];
      status_word[StatusUncorrLsb+g] = status_uncorr_q[g];
    end
  end

  always_comb begin : proc_read
    read_ok   = 1'b1;
    read_data = '0;
    if (|hit_state) begin
      for (int g = 0; g < GroupSlots; g++) begin
        if (hit_state[g]) begin
          read_data[StateLsb+:3]         = state_i[g];
          read_data[StateReplayingBit]   = replaying_i[g];
          read_data[StateEntriesLsb+:4]  = 4'(entries_i[g]);
          read_data[StateRestartsLsb+:2] = restarts_i[g];
          read_data[StateSwRecoveryBit]  = sw_recovery_i[g];
        end
      end
    end else if (|hit_cause) begin
      for (int g = 0; g < GroupSlots; g++) begin
        if (hit_cause[g]) begin
          read_data[CauseCodeLsb+:4]        = cause_i[g];
          read_data[CauseLockBit]           = cause_lock_i[g];
          read_data[CauseDoneLsb+:DoneBits] = done_count_q[g];
        end
      end
    end else if (|hit_corr) begin
      for (int g = 0; g < GroupSlots; g++) begin
        if (hit_corr[g]) read_data[CountBits-1:0] = corr_count_q[g];
      end
    end else if (|hit_uncorr) begin
      for (int g = 0; g < GroupSlots; g++) begin
        if (hit_uncorr[g]) read_data[CountBits-1:0] = uncorr_count_q[g];
      end
    end else begin
      case (word_offset)
        OffId:        read_data = RecIdValue;
        OffConfig:    read_data = config_word;
        OffPolicy:    read_data = 32'(defer_triple_q);
        OffIrqEnable: read_data = 32'({irq_en_done_q, irq_en_uncorr_q});
        OffResync:    read_data = '0;
        OffStatus:    read_data = status_word;
        default:      read_ok = 1'b0;
      endcase
    end
  end

  // One response register: the request is taken when no response waits or the waiting one is
  // taken; a write to a read-only register is ignored without an error (read_ok covers only
  // the offsets that exist).
  dl_reg_rsp #(
    .rsp_t(rsp_t)
  ) u_rsp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_we_i   (req_i.we),
    .req_src_i  (req_i.src),
    .req_ready_o(req_ready_o),
    .accept_o   (accept),
    .read_data_i(read_data),
    .read_ok_i  (read_ok),
    .rsp_valid_o(rsp_valid_o),
    .rsp_ready_i(rsp_ready_i),
    .rsp_o      (rsp_o)
  );

`ifndef SYNTHESIS
  // The per-slot address decodes are one-hot.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    {hit_state, hit_cause, hit_corr, hit_uncorr}
  ))
  else $error("dl_recovery_regs: two registers decoded at one offset");
`endif

endmodule
