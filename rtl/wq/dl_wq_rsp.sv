// dl_wq_rsp: response side of the work-queue dispatcher. One answer buffer (rdata, err) per
// register-bus requester, written by the register decode (plain accesses and pops answered at
// acceptance), by the dispatcher's answers without a descriptor (several cores per cycle) and by
// its descriptor stage (one per cycle). Each requester has at most one access outstanding, so a
// buffer is always free when its answer comes. A round-robin arbiter moves one buffered answer
// per cycle into the response register, which holds until rsp_ready_i.
// Latency: an answer written at edge t is in the response register at edge t + 1 at the
// earliest (rsp_valid_o in cycle t + 2 counting the writing cycle as t).
module dl_wq_rsp #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  parameter  type             rsp_t    = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     NumSrcs  = dl_pkg::dl_reg_srcs(Cfg),
  localparam int unsigned     NumCores = Cfg.NumCores,
  localparam int unsigned     SrcBits  = dl_pkg::RegSrcBits,
  localparam int unsigned     CBits    = dl_wq_pkg::CoreIdxBits
) (
  // clock and reset
  input  logic                clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                rst_ni,
  // verilator lint_on SYNCASYNCNET
  // answer at acceptance (register decode)
  input  logic                imm_valid_i,
  input  logic [ SrcBits-1:0] imm_src_i,
  input  logic [        31:0] imm_rdata_i,
  input  logic                imm_err_i,
  // answers without a descriptor (dispatcher): rdata is the empty value, or 0 with err
  input  logic [NumCores-1:0] ans_valid_i,
  input  logic [NumCores-1:0] ans_err_i,
  // descriptor answer (dispatcher)
  input  logic                desc_valid_i,
  input  logic [   CBits-1:0] desc_core_i,
  input  logic [        31:0] desc_low_i,
  // register target response port
  output logic                rsp_valid_o,
  input  logic                rsp_ready_i,
  output rsp_t                rsp_o,
  // buffered answers of the cores, for the assertions of the park protocol
  output logic [NumCores-1:0] pending_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_wq_rsp: invalid configuration");
  end

  typedef logic [NumSrcs-1:0] src_vec_t;

  // ---------------------------------------------------------------------------------------------
  // Answer buffers
  // ---------------------------------------------------------------------------------------------

  src_vec_t                     buf_valid_q;
  logic     [NumSrcs-1:0][31:0] buf_rdata_q;
  src_vec_t                     buf_err_q;
  src_vec_t                     write;
  logic     [NumSrcs-1:0][31:0] write_rdata;
  src_vec_t                     write_err;
  src_vec_t                     take;  // moved into the response register this cycle

  always_comb begin : proc_write
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      write[s]       = imm_valid_i && (imm_src_i == SrcBits'(s));
      write_rdata[s] = imm_rdata_i;
      write_err[s]   = imm_err_i;
      if (s < NumCores) begin
        if (desc_valid_i && (desc_core_i == CBits'(s))) begin
          write[s]       = 1'b1;
          write_rdata[s] = desc_low_i;
          write_err[s]   = 1'b0;
        end else if (ans_valid_i[s]) begin
          write[s]       = 1'b1;
          write_rdata[s] = ans_err_i[s] ? 32'd0 : dl_wq_pkg::EmptyValue;
          write_err[s]   = ans_err_i[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_buf_valid
    if (!rst_ni) begin
      buf_valid_q <= '0;
    end else begin
      buf_valid_q <= (buf_valid_q & ~take) | write;
    end
  end

  always_ff @(posedge clk_i) begin : proc_buf_data
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      if (write[s]) begin
        buf_rdata_q[s] <= write_rdata[s];
        buf_err_q[s]   <= write_err[s];
      end
    end
  end

  assign pending_o = buf_valid_q[NumCores-1:0];

  // ---------------------------------------------------------------------------------------------
  // Response register, loaded round-robin from the buffers
  // ---------------------------------------------------------------------------------------------

  logic                           out_valid_q;
  rsp_t                           out_q;
  logic                           load;
  src_vec_t                       gnt;
  logic     [$clog2(NumSrcs)-1:0] gnt_idx;
  logic                           gnt_valid;
  rsp_t                           sel;

  assign load = !out_valid_q || rsp_ready_i;

  dl_rr_arb #(
    .NumReq   (NumSrcs),
    .LockGrant(1'b0)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (buf_valid_q),
    .ready_i  (load),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (gnt_valid)
  );

  assign take = load ? gnt : '0;

  always_comb begin : proc_sel
    sel     = '0;
    sel.src = SrcBits'(gnt_idx);
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      if (gnt[s]) begin
        sel.rdata |= buf_rdata_q[s];
        sel.err |= buf_err_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_out_valid
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin : proc_out_data
    if (load && gnt_valid) begin
      out_q <= sel;
    end
  end

  assign rsp_valid_o = out_valid_q;
  assign rsp_o       = out_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write & buf_valid_q & ~take) == '0)
  else $error("dl_wq_rsp: answer to a requester whose buffer is full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("dl_wq_rsp: arbiter grant not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
    rsp_o
  ))
  else $error("dl_wq_rsp: response changed before it was taken");

  // The register decode and the dispatcher never answer the same core in one cycle.
  for (genvar c = 0; c < NumCores; c++) begin : gen_one_writer
    logic [2:0] writers;
    assign writers = {
      imm_valid_i && (imm_src_i == SrcBits'(c)),
      ans_valid_i[c],
      desc_valid_i && (desc_core_i == CBits'(c))
    };
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(writers))
    else $error("dl_wq_rsp: two answers for core %0d in one cycle", c);
  end
`endif

endmodule
