// dl_recovery_backup: one SECDED backup set of the rapid recovery unit (x1 .. x31, next PC and the
// packed dl_csr_state_t, BackupWords words of 39 bits in flops, a valid bit per register word and
// one for the CSR and PC words). Write: the report (enable capture_i, early) and its accept bit
// (accept_i, late) are registered in cycle t (report stage); in cycle t + 1 an accepted report is
// encoded and written (register words by rf_we, the PC and every CSR word) and its retire bit
// leaves on retire_o. A report whose commits are those of a cycle in which the core was a helper
// (report_helper_i) is not accepted; while helper_i, every word is invalid. Check:
// check_start_i starts CheckBeats beats; beat b decodes words CheckLanes * b .. CheckLanes * b +
// CheckLanes - 1, rewrites every corrected valid word in place at the end of the beat and reports
// the number of corrected and uncorrectable valid words of the beat; the caller keeps the set
// frozen (no accept) while it checks. Restore: restore_beat_i selects x(2k + 1) and x(2k + 2) (x31
// alone in the last beat); invalid words read 0; the CSR state and PC words (0 while invalid) are
// presented in every beat. Outputs restore_o without valid or write enables (the controller sets
// them). Latency: combinational from flops on the check and restore outputs.
module dl_recovery_backup #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  parameter  type             backup_t  = dl_pkg::dl_backup_t,
  parameter  type             restore_t = dl_pkg::dl_restore_t,
  localparam int unsigned     CntBits   = $clog2(dl_recovery_pkg::CheckLanes + 1)
) (
  // clock and reset
  input logic clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  // report stage
  input backup_t report_i,
  input logic capture_i,  // early: load the stage
  input logic accept_i,  // late in the cycle
  input logic retire_i,  // retire of this report
  input logic helper_i,  // core is a helper in this cycle
  input logic report_helper_i,  // core was a helper in the cycle this report describes
  output logic retire_o,  // accepted retire (t + 1)
  output logic write_o,  // a report is written
  // check
  input logic check_start_i,
  output logic check_valid_o,  // a beat is checked
  output logic check_last_o,  // last beat
  output logic [CntBits-1:0] check_corr_o,  // corrected words
  output logic [CntBits-1:0] check_uncorr_o,  // uncorrectable words
  // restore read
  input logic [dl_recovery_pkg::RestoreBeatBits-1:0] restore_beat_i,
  output restore_t restore_o
);

  import dl_recovery_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_recovery_backup: invalid configuration");
  end
  if ($bits(backup_t) != $bits(dl_pkg::dl_backup_t)) begin : gen_type_check
    $fatal(1, "dl_recovery_backup: backup_t must have the layout of dl_backup_t");
  end

  localparam int unsigned CheckSlots = CheckBeats * CheckLanes;

  // ---------------------------------------------------------------------------------------------
  // Report stage: the late accept reaches one flop; the report waits in a datapath register
  // ---------------------------------------------------------------------------------------------

  dl_pkg::dl_backup_t report_q;
  logic               accept_q;
  logic               retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_accept
    if (!rst_ni) begin
      accept_q <= 1'b0;
      retire_q <= 1'b0;
    end else begin
      accept_q <= capture_i && accept_i && !report_helper_i;
      retire_q <= capture_i && accept_i && !report_helper_i && retire_i;
    end
  end

  // The enable is early (controller state and the report's helper flag, flops); the late accept
  // reaches accept_q only.
  always_ff @(posedge clk_i) begin : proc_report
    if (capture_i) begin
      report_q <= dl_pkg::dl_backup_t'(report_i);
    end
  end

  assign write_o  = accept_q;
  assign retire_o = retire_q;

  // ---------------------------------------------------------------------------------------------
  // Encoders (between the report stage and the words)
  // ---------------------------------------------------------------------------------------------

  code_word_t [         1:0] rf_code;
  code_word_t                pc_code;
  code_word_t [CsrWords-1:0] csr_code;
  csr_words_t                csr_flat;

  assign csr_flat = csr_words_t'(report_q.csr);

  for (genvar i = 0; i < 2; i++) begin : gen_rf_enc
    dl_secded_enc u_enc (
      .data_i    (report_q.rf_wdata[i]),
      .codeword_o(rf_code[i])
    );
  end

  dl_secded_enc u_pc_enc (
    .data_i    (report_q.next_pc),
    .codeword_o(pc_code)
  );

  for (genvar j = 0; j < CsrWords; j++) begin : gen_csr_enc
    dl_secded_enc u_enc (
      .data_i    (csr_flat[DataBits*j+:DataBits]),
      .codeword_o(csr_code[j])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Check beats
  // ---------------------------------------------------------------------------------------------

  logic                     check_active_q;
  logic [CheckBeatBits-1:0] check_beat_q;
  logic                     check_last;

  assign check_last = check_active_q && (check_beat_q == CheckBeatBits'(CheckBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_check_beat
    if (!rst_ni) begin
      check_active_q <= 1'b0;
      check_beat_q   <= '0;
    end else if (check_start_i) begin
      check_active_q <= 1'b1;
      check_beat_q   <= '0;
    end else if (check_last) begin
      check_active_q <= 1'b0;
      check_beat_q   <= '0;
    end else if (check_active_q) begin
      check_beat_q <= check_beat_q + 1'b1;
    end
  end

  code_word_t [BackupWords-1:0] words_q;
  logic       [    RfWords-1:0] rf_valid_q;
  logic                         csr_valid_q;
  logic       [ CheckSlots-1:0] slot_valid;  // word of the slot exists and is valid
  code_word_t [ CheckSlots-1:0] slot_word;

  for (genvar i = 0; i < CheckSlots; i++) begin : gen_slot
    if (i < RfWords) begin : gen_rf
      assign slot_valid[i] = rf_valid_q[i];
      assign slot_word[i]  = words_q[i];
    end else if (i < BackupWords) begin : gen_state
      assign slot_valid[i] = csr_valid_q;
      assign slot_word[i]  = words_q[i];
    end else begin : gen_none
      assign slot_valid[i] = 1'b0;
      assign slot_word[i]  = '0;
    end
  end

  logic       [CheckLanes-1:0] lane_valid;
  logic       [CheckLanes-1:0] lane_single;
  logic       [CheckLanes-1:0] lane_double;
  code_word_t [CheckLanes-1:0] lane_fixed;  // corrected data, encoded again

  for (genvar l = 0; l < CheckLanes; l++) begin : gen_lane
    code_word_t lane_word;
    logic [DataBits-1:0] lane_data;
    logic [6:0] lane_syndrome;
    logic lane_single_raw;
    logic lane_double_raw;

    always_comb begin : proc_lane_select
      lane_word     = '0;
      lane_valid[l] = 1'b0;
      for (int b = 0; b < CheckBeats; b++) begin
        if (check_beat_q == CheckBeatBits'(b)) begin
          lane_word     = slot_word[CheckLanes*b+l];
          lane_valid[l] = slot_valid[CheckLanes*b+l];
        end
      end
    end

    dl_secded_dec u_dec (
      .codeword_i    (lane_word),
      .data_o        (lane_data),
      .syndrome_o    (lane_syndrome),
      .single_error_o(lane_single_raw),
      .double_error_o(lane_double_raw)
    );

    dl_secded_enc u_reenc (
      .data_i    (lane_data),
      .codeword_o(lane_fixed[l])
    );

    // The syndrome itself is not needed: single and double error flags carry its verdict.
    logic unused_syndrome;
    assign unused_syndrome = ^lane_syndrome;

    assign lane_single[l]  = check_active_q && lane_valid[l] && lane_single_raw;
    assign lane_double[l]  = check_active_q && lane_valid[l] && lane_double_raw;
  end

  always_comb begin : proc_check_counts
    check_corr_o   = '0;
    check_uncorr_o = '0;
    for (int l = 0; l < CheckLanes; l++) begin
      check_corr_o   = check_corr_o + CntBits'(lane_single[l]);
      check_uncorr_o = check_uncorr_o + CntBits'(lane_double[l]);
    end
  end

  assign check_valid_o = check_active_q;
  assign check_last_o  = check_last;

  // ---------------------------------------------------------------------------------------------
  // Words: report writes, in-place corrections, valid bits
  // ---------------------------------------------------------------------------------------------

  for (genvar w = 0; w < BackupWords; w++) begin : gen_word
    localparam int unsigned Beat = w / CheckLanes;
    localparam int unsigned Lane = w % CheckLanes;

    logic       fix;
    logic       report_we;
    code_word_t report_data;

    assign fix = lane_single[Lane] && (check_beat_q == CheckBeatBits'(Beat));

    if (w < RfWords) begin : gen_rf_write
      logic wr0;
      logic wr1;
      assign wr0 = report_q.rf_we[0] && (report_q.rf_waddr[0] == 5'(w + 1));
      assign wr1 = report_q.rf_we[1] && (report_q.rf_waddr[1] == 5'(w + 1));
      // Slot 1 is the younger commit and wins when both write one register.
      assign report_we = accept_q && (wr0 || wr1);
      assign report_data = wr1 ? rf_code[1] : rf_code[0];
    end else if (w == PcWord) begin : gen_pc_write
      assign report_we   = accept_q;
      assign report_data = pc_code;
    end else begin : gen_csr_write
      assign report_we   = accept_q;
      assign report_data = csr_code[w-CsrWord0];
    end

    always_ff @(posedge clk_i) begin : proc_word
      if (fix) begin
        words_q[w] <= lane_fixed[Lane];
      end else if (report_we) begin
        words_q[w] <= report_data;
      end
    end

    if (w < RfWords) begin : gen_rf_valid
      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_valid
        if (!rst_ni) begin
          rf_valid_q[w] <= 1'b0;
        end else if (helper_i) begin
          rf_valid_q[w] <= 1'b0;
        end else if (report_we) begin
          rf_valid_q[w] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_csr_valid
    if (!rst_ni) begin
      csr_valid_q <= 1'b0;
    end else if (helper_i) begin
      csr_valid_q <= 1'b0;
    end else if (accept_q) begin
      csr_valid_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Restore read
  // ---------------------------------------------------------------------------------------------

  csr_words_t csr_data;

  for (genvar j = 0; j < CsrWords; j++) begin : gen_csr_data
    assign csr_data[DataBits*j+:DataBits] = words_q[CsrWord0+j][DataBits-1:0];
  end

  always_comb begin : proc_restore
    restore_o = '0;
    if (csr_valid_q) begin
      restore_o.csr = dl_pkg::dl_csr_state_t'(csr_data[dl_pkg::CsrStateBits-1:0]);
      restore_o.pc  = words_q[PcWord][DataBits-1:0];
    end
    restore_o.rf_waddr[0] = 5'({restore_beat_i, 1'b1});
    restore_o.rf_waddr[1] = 5'({restore_beat_i, 1'b0}) + 5'd2;
    for (int k = 0; k < RestoreBeats; k++) begin
      if (restore_beat_i == RestoreBeatBits'(k)) begin
        restore_o.rf_we[0] = 1'b1;
        restore_o.rf_wdata[0] = rf_valid_q[2*k] ? words_q[2*k][DataBits-1:0] : '0;
        if (2 * k + 1 < RfWords) begin
          restore_o.rf_we[1] = 1'b1;
          restore_o.rf_wdata[1] = rf_valid_q[2*k+1] ? words_q[2*k+1][DataBits-1:0] : '0;
        end
      end
    end
  end

  // The bits above the packed CSR state in the last CSR word are always 0.
  logic unused_csr_pad;
  assign unused_csr_pad = ^csr_data[CsrWords*DataBits-1:dl_pkg::CsrStateBits];

  // The report's retire field is chosen by the caller (retire_i).
  logic unused_report;
  assign unused_report = report_q.mem_retire;

`ifndef SYNTHESIS
  // The set is frozen while it is checked: no report write during a check beat.
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_active_q |-> !accept_q)
  else $error("dl_recovery_backup: report written during a check");
  // The report stage is loaded whenever a report is accepted.
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_q |-> $past(capture_i))
  else $error("dl_recovery_backup: report accepted without its capture");
  // A check starts only when none is running.
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_start_i |-> !check_active_q)
  else $error("dl_recovery_backup: check started twice");
`endif

endmodule
