// dl_event_rsp: per-requester response registers of the event page and the choice of the one
// response that leaves per cycle.
// Loads: an immediate answer of the executing request (ready in the next cycle), and per core
// slot the answer of a parked read resolved this cycle (ready one cycle later, so that the
// requester's park flag has fallen a cycle before its response leaves).
// Output: response valid/ready; round-robin among the ready registers (dl_rr_arb with a locked
// grant, so the response holds until taken). Each requester has at most one access outstanding,
// so a register is never loaded while it holds a response (asserted).
// Latency: immediate load in cycle e -> response valid from e + 1; resolved load in r -> r + 2.
module dl_event_rsp #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  parameter  type             rsp_t    = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     NumSrcs  = dl_pkg::dl_reg_srcs(Cfg),
  localparam int unsigned     NumCores = Cfg.NumCores,
  localparam int unsigned     SrcBits  = dl_pkg::RegSrcBits
) (
  // clock and reset
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // immediate answer of the executing request
  input  logic                      now_valid_i,
  input  logic [ SrcBits-1:0]       now_src_i,
  input  logic [        31:0]       now_rdata_i,
  input  logic                      now_err_i,
  // answers of parked reads of the core slots (never an error)
  input  logic [NumCores-1:0]       late_valid_i,
  input  logic [NumCores-1:0][31:0] late_rdata_i,
  // occupancy, for the requester checks of the event page
  output logic [ NumSrcs-1:0]       busy_o,
  // response port
  output logic                      rsp_valid_o,
  input  logic                      rsp_ready_i,
  output rsp_t                      rsp_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_event_rsp: invalid configuration");
  end

  localparam int unsigned IdxBits = (NumSrcs > 1) ? $clog2(NumSrcs) : 1;

  typedef logic [NumSrcs-1:0] src_vec_t;

  src_vec_t                     valid_q;
  src_vec_t                     hold_q;  // loaded from a parked read: not ready before next cycle
  logic     [NumSrcs-1:0][31:0] rdata_q;
  src_vec_t                     err_q;
  src_vec_t                     load_now;
  src_vec_t                     load_late;
  src_vec_t                     ready;
  src_vec_t                     gnt;
  logic     [IdxBits-1:0]       gnt_idx;
  logic                         gnt_valid;
  src_vec_t                     taken;

  always_comb begin : proc_load
    load_now  = '0;
    load_late = '0;
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      load_now[s] = now_valid_i && (now_src_i == SrcBits'(s));
    end
    load_late[NumCores-1:0] = late_valid_i;
  end

  assign ready = valid_q & ~hold_q;

  dl_rr_arb #(
    .NumReq   (NumSrcs),
    .LockGrant(1'b1)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (ready),
    .ready_i  (rsp_ready_i),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (gnt_valid)
  );

  assign taken = gnt & {NumSrcs{rsp_ready_i}};

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      valid_q <= '0;
      hold_q  <= '0;
    end else begin
      valid_q <= (valid_q & ~taken) | load_now | load_late;
      hold_q  <= load_late;
    end
  end

  always_ff @(posedge clk_i) begin : proc_data
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      if (load_now[s]) begin
        rdata_q[s] <= now_rdata_i;
        err_q[s]   <= now_err_i;
      end else if (load_late[s]) begin
        rdata_q[s] <= late_rdata_i[s];
        err_q[s]   <= 1'b0;
      end
    end
  end

  always_comb begin : proc_rsp
    rsp_o = '0;
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      if (gnt[s]) begin
        rsp_o.rdata |= rdata_q[s];
        rsp_o.err |= err_q[s];
      end
    end
    rsp_o.src = SrcBits'(gnt_idx);
  end

  assign rsp_valid_o = gnt_valid;
  assign busy_o      = valid_q;

`ifndef SYNTHESIS
  // A register is loaded only when free, and by one source at a time.
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((load_now | load_late) & valid_q) == '0)
  else $error("dl_event_rsp: response register loaded while it holds a response");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (load_now & load_late) == '0)
  else $error("dl_event_rsp: immediate and parked answer for one requester in one cycle");
  // The grant is one-hot and only to a ready register.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt) && ((gnt & ~ready) == '0))
  else $error("dl_event_rsp: grant not one-hot or to a register that is not ready");
  // A response holds until taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
    rsp_o
  ))
  else $error("dl_event_rsp: response changed before it was taken");
`endif

endmodule
