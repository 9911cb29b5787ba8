// dl_event_plic: interrupt controller, register target of page PageIrqCtrl and of the alias
// page's interrupt window. 64 level-sensitive lines with a gateway each (pending, claimed), a
// 3-bit priority per line (0 never interrupts), one target per logical core with its line
// enables and threshold, and one pipelined search per target (dl_event_plic_tree).
// Claim (read of CLAIM): takes the target's registered top line and validates it against the
// current pending, enable and priority registers; a valid claim clears pending and sets
// claimed, otherwise it answers 0. Complete (write of CLAIM): clears claimed if the line is
// enabled for the target. A line is pending again once completed while still high.
// Register port: request valid/ready, response valid/ready, in order. An accepted request is
// registered and executes in the next cycle when the response register is free (or empties in
// that cycle); its response leaves the cycle after it executes.
// Latency: irq_i -> pending one cycle; pending -> external_o two cycles (the search).
module dl_event_plic #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  parameter  type             req_t    = dl_pkg::dl_reg_req_t,
  parameter  type             rsp_t    = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     NumCores = Cfg.NumCores,
  localparam int unsigned     NumLines = dl_event_pkg::NumLines
) (
  // clock and reset
  input  logic                clk_i,
  input  logic                rst_ni,
  // register target port
  input  logic                req_valid_i,
  output logic                req_ready_o,
  input  req_t                req_i,
  input  logic                req_alias_i,
  output logic                rsp_valid_o,
  input  logic                rsp_ready_i,
  output rsp_t                rsp_o,
  // external lines (synchronized, level)
  input  logic [NumLines-1:0] irq_i,
  // machine external interrupt per target, registered
  output logic [NumCores-1:0] external_o
);

  import dl_event_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_event_plic: invalid configuration");
  end
  if ((Cfg.NumIrqLines != NumLines) || (Cfg.NumIrqPrio != (1 << PrioBits))) begin : gen_irq_check
    $fatal(1, "dl_event_plic: built for 64 lines and eight priority levels");
  end

  localparam int unsigned SrcBits = dl_pkg::RegSrcBits;

  typedef logic [NumLines-1:0] line_vec_t;
  typedef logic [NumCores-1:0] core_vec_t;

  // ---------------------------------------------------------------------------------------------
  // Request register and execute handshake
  // ---------------------------------------------------------------------------------------------

  logic exec_q;  // a request waits in the request register
  req_t req_q;
  logic alias_q;
  logic exec_go;  // it executes in this cycle
  logic rsp_valid_q;
  rsp_t rsp_q;

  assign exec_go     = exec_q && (!rsp_valid_q || rsp_ready_i);
  assign req_ready_o = !exec_q || exec_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_handshake
    if (!rst_ni) begin
      exec_q      <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      exec_q      <= (exec_q && !exec_go) || (req_valid_i && req_ready_o);
      rsp_valid_q <= exec_go || (rsp_valid_q && !rsp_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin : proc_req_data
    if (req_valid_i && req_ready_o) begin
      req_q   <= req_i;
      alias_q <= req_alias_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [3:0] {
    IcOpError,
    IcOpInfo,
    IcOpPendingLo,
    IcOpPendingHi,
    IcOpClaimedLo,
    IcOpClaimedHi,
    IcOpPrio,
    IcOpEnableLo,
    IcOpEnableHi,
    IcOpThreshold,
    IcOpClaim,
    IcOpTop
  } ic_op_e;

  ic_op_e                  op;
  line_vec_t               prio_sel;  // one-hot line of IC_PRIORITY
  core_vec_t               tgt_sel;  // one-hot target of a target-block register
  logic      [SrcBits-1:0] src;
  logic      [       31:0] wmask;
  logic                    do_write;
  logic                    do_read;

  assign src      = req_q.src;
  assign do_write = exec_go && req_q.we;
  assign do_read  = exec_go && !req_q.we;

  always_comb begin : proc_wmask
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{req_q.be[b]}};
    end
  end

  always_comb begin : proc_decode
    logic [           11:2] offset;
    logic [CoreIdxBits-1:0] tgt_idx;
    logic                   tgt_ok;
    logic [            7:0] global_word;  // word offset of a global register
    logic [            4:0] block_word;  // word offset inside a target block
    offset = req_q.offset[11:2];
    global_word = {offset[7:2], 2'b00};
    block_word = {offset[4:2], 2'b00};
    op = IcOpError;
    prio_sel = '0;
    tgt_sel = '0;
    tgt_idx = alias_q ? CoreIdxBits'(src) : offset[5+:CoreIdxBits];
    tgt_ok   = alias_q ? ((src < SrcBits'(NumCores)) && (offset[11:5] == '0))
                       : ((offset[11:8] == OffIcTargetBase[11:8]) && (32'(tgt_idx) < NumCores));
    if (!alias_q && (offset[11:8] == 4'h0)) begin
      case (global_word)
        OffIcInfo[7:0]:      op = IcOpInfo;
        OffIcPendingLo[7:0]: op = IcOpPendingLo;
        OffIcPendingHi[7:0]: op = IcOpPendingHi;
        OffIcClaimedLo[7:0]: op = IcOpClaimedLo;
        OffIcClaimedHi[7:0]: op = IcOpClaimedHi;
        default:             op = IcOpError;
      endcase
    end
    if (!alias_q && (offset[11:8] == OffIcPrioBase[11:8])) begin
      op = IcOpPrio;
      for (int unsigned l = 0; l < NumLines; l++) begin
        prio_sel[l] = (offset[7:2] == LineIdxBits'(l));
      end
    end
    if (tgt_ok) begin
      for (int unsigned t = 0; t < NumCores; t++) begin
        tgt_sel[t] = (tgt_idx == CoreIdxBits'(t));
      end
      case (block_word)
        TgtRegEnableLo:  op = IcOpEnableLo;
        TgtRegEnableHi:  op = IcOpEnableHi;
        TgtRegThreshold: op = IcOpThreshold;
        TgtRegClaim:     op = IcOpClaim;
        TgtRegTop:       op = IcOpTop;
        default:         op = IcOpError;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Configuration registers: priorities, enables, thresholds
  // ---------------------------------------------------------------------------------------------

  logic      [NumLines-1:0][PrioBits-1:0] prio_q;
  line_vec_t [NumCores-1:0]               enable_q;
  logic      [NumCores-1:0][PrioBits-1:0] threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_config
    if (!rst_ni) begin
      prio_q      <= '0;
      enable_q    <= '0;
      threshold_q <= '0;
    end else if (do_write) begin
      for (int unsigned l = 0; l < NumLines; l++) begin
        if ((op == IcOpPrio) && prio_sel[l] && req_q.be[0]) begin
          prio_q[l] <= req_q.wdata[PrioBits-1:0];
        end
      end
      for (int unsigned t = 0; t < NumCores; t++) begin
        if (tgt_sel[t]) begin
          if (op == IcOpEnableLo) begin
            enable_q[t][31:0] <= (enable_q[t][31:0] & ~wmask) | (req_q.wdata & wmask);
          end
          if (op == IcOpEnableHi) begin
            enable_q[t][63:32] <= (enable_q[t][63:32] & ~wmask) | (req_q.wdata & wmask);
          end
          if ((op == IcOpThreshold) && req_q.be[0]) begin
            threshold_q[t] <= req_q.wdata[PrioBits-1:0];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Search per target
  // ---------------------------------------------------------------------------------------------

  core_vec_t                                 top_valid;
  logic      [NumCores-1:0][LineIdxBits-1:0] top_line;
  logic      [NumCores-1:0][   PrioBits-1:0] top_prio;
  line_vec_t                                 pending_q;
  line_vec_t                                 claimed_q;

  for (genvar t = 0; t < NumCores; t++) begin : gen_target
    dl_event_plic_tree u_tree (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pending_i  (pending_q),
      .enable_i   (enable_q[t]),
      .prio_i     (prio_q),
      .threshold_i(threshold_q[t]),
      .top_valid_o(top_valid[t]),
      .top_line_o (top_line[t]),
      .top_prio_o (top_prio[t]),
      .irq_o      (external_o[t])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Claim and complete
  // ---------------------------------------------------------------------------------------------

  logic                        sel_top_valid;  // the addressed target's registered search result
  logic      [LineIdxBits-1:0] sel_top_line;
  logic      [   PrioBits-1:0] sel_top_prio;
  line_vec_t                   sel_enable;
  line_vec_t                   top_onehot;
  line_vec_t                   prio_nonzero;
  logic                        claim_ok;
  line_vec_t                   claim_clr;  // pending cleared, claimed set
  line_vec_t                   complete_clr;  // claimed cleared

  always_comb begin : proc_target_mux
    sel_top_valid = 1'b0;
    sel_top_line  = '0;
    sel_top_prio  = '0;
    sel_enable    = '0;
    for (int unsigned t = 0; t < NumCores; t++) begin
      if (tgt_sel[t]) begin
        sel_top_valid |= top_valid[t];
        sel_top_line |= top_line[t];
        sel_top_prio |= top_prio[t];
        sel_enable |= enable_q[t];
      end
    end
  end

  always_comb begin : proc_claim
    for (int unsigned l = 0; l < NumLines; l++) begin
      prio_nonzero[l] = (prio_q[l] != '0);
      top_onehot[l]   = (sel_top_line == LineIdxBits'(l));
    end
    // The search result is two cycles old: validate it against this cycle's registers, so that
    // no line is claimed twice.
    claim_ok  = sel_top_valid && ((top_onehot & pending_q & sel_enable & prio_nonzero) != '0);
    claim_clr = (do_read && (op == IcOpClaim) && claim_ok) ? top_onehot : '0;
  end

  always_comb begin : proc_complete
    line_vec_t complete_onehot;
    for (int unsigned l = 0; l < NumLines; l++) begin
      complete_onehot[l] = (req_q.wdata[LineIdxBits-1:0] == LineIdxBits'(l));
    end
    complete_clr = (do_write && (op == IcOpClaim) && req_q.be[0])
                 ? (complete_onehot & claimed_q & sel_enable) : '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Gateways: a level request becomes pending once, stays until claimed, and not again before
  // it is completed
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_gateway
    if (!rst_ni) begin
      pending_q <= '0;
      claimed_q <= '0;
    end else begin
      pending_q <= (pending_q | (irq_i & ~claimed_q)) & ~claim_clr;
      claimed_q <= (claimed_q & ~complete_clr) | claim_clr;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------

  logic [31:0] read_data;
  logic [31:0] info_word;

  assign info_word = {16'h0, 4'(NumCores), 4'(Cfg.NumIrqPrio), 8'(NumLines)};

  always_comb begin : proc_read
    read_data = '0;
    case (op)
      IcOpInfo:      read_data = info_word;
      IcOpPendingLo: read_data = pending_q[31:0];
      IcOpPendingHi: read_data = pending_q[63:32];
      IcOpClaimedLo: read_data = claimed_q[31:0];
      IcOpClaimedHi: read_data = claimed_q[63:32];
      IcOpPrio: begin
        for (int unsigned l = 0; l < NumLines; l++) begin
          if (prio_sel[l]) read_data[PrioBits-1:0] |= prio_q[l];
        end
      end
      IcOpEnableLo:  read_data = sel_enable[31:0];
      IcOpEnableHi:  read_data = sel_enable[63:32];
      IcOpThreshold: begin
        for (int unsigned t = 0; t < NumCores; t++) begin
          if (tgt_sel[t]) read_data[PrioBits-1:0] |= threshold_q[t];
        end
      end
      IcOpClaim: begin
        read_data[ClaimValidBit]   = claim_ok;
        read_data[LineIdxBits-1:0] = claim_ok ? sel_top_line : '0;
      end
      IcOpTop: begin
        read_data[ClaimValidBit]        = sel_top_valid;
        read_data[TopPrioLsb+:PrioBits] = sel_top_prio;
        read_data[LineIdxBits-1:0]      = sel_top_line;
      end
      default:       read_data = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin : proc_rsp_data
    if (exec_go) begin
      rsp_q.rdata <= req_q.we ? '0 : read_data;
      // Writes to read-only registers are ignored without an error.
      rsp_q.err   <= (op == IcOpError);
      rsp_q.src   <= src;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // verilator lint_off UNUSEDSIGNAL
  // Nothing on this page blocks; byte offsets inside a word select nothing.
  logic unused_bits;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_bits = ^{req_q.try_only, req_q.offset[1:0]};

`ifndef SYNTHESIS
  // A request that waits holds its payload (register-bus handshake).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
    req_i
  ) && $stable(
    req_alias_i
  ))
  else $error("dl_event_plic: request changed before it was accepted");
  // The decoded selects are one-hot or empty.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tgt_sel) && $onehot0(prio_sel))
  else $error("dl_event_plic: target or priority select not one-hot");
  // A response holds until it is taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
    rsp_o
  ))
  else $error("dl_event_plic: response changed before it was taken");
  // A claimed line was pending; a line is never pending and claimed at once.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (claim_clr & ~pending_q) == '0)
  else $error("dl_event_plic: claim of a line that is not pending");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_q & claimed_q) == '0)
  else $error("dl_event_plic: line pending and claimed at once");
  // At most one line is claimed and at most one completed per cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    claim_clr
  ) && $onehot0(
    complete_clr
  ))
  else $error("dl_event_plic: more than one line claimed or completed in a cycle");
`endif

endmodule
