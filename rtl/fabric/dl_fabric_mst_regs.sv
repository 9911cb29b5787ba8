// dl_fabric_mst_regs: register target of the fabric master (page PageFabric): the aging limit,
// the token-bucket settings of every source, and the per-class counters of grants, stall cycles
// and maximum wait. Class of a request: its AxQOS mapped onto the cluster's classes, the top
// quarter (two classes: half) of AxQOS being class 0, the urgent class.
// Register port: request valid/ready (ready while no response is pending), response valid/ready
// one cycle after the request, held until taken; writes honour the byte enables. An offset
// outside the map answers err; writes to read-only registers are ignored.
// Counters: grants add the AR and AW grants of the class each cycle; stalls add one in every
// cycle where a request of the class waits ungranted; max wait keeps the longest wait at grant.
// All wrap at 32 bits (max wait saturates at 16 bits); CTRL bit 0 clears them.
// Timing: the grants come late from the arbiters, so the events of cycle t (request, grant,
// class per source, wait of the granted source) are registered at edge t and counted at edge
// t + 1; the counters lag the events by one cycle. A clear also drops the registered events.
module dl_fabric_mst_regs #(
  parameter dl_pkg::dl_cfg_t                   Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter type                               reg_req_t  = dl_pkg::dl_reg_req_t,
  parameter type                               reg_rsp_t  = dl_pkg::dl_reg_rsp_t,
  parameter int unsigned                       NumSrc     = 4,
  parameter logic            [NumSrc-1:0][3:0] QosInReset = '0,
  parameter int unsigned                       WaitBits   = 16,
  parameter int unsigned                       RateBits   = 12,
  parameter int unsigned                       BucketBits = 8,
  parameter int unsigned                       TokenBits  = 16
) (
  // clock and reset
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  // register target port
  input  logic                                    reg_req_valid_i,
  input  reg_req_t                                reg_req_i,
  output logic                                    reg_req_ready_o,
  output logic                                    reg_rsp_valid_o,
  output reg_rsp_t                                reg_rsp_o,
  input  logic                                    reg_rsp_ready_i,
  // settings
  output logic     [WaitBits-1:0]                 age_limit_o,
  output logic     [  NumSrc-1:0]                 reg_enable_o,
  output logic     [  NumSrc-1:0][  RateBits-1:0] reg_rate_o,
  output logic     [  NumSrc-1:0][BucketBits-1:0] reg_bucket_o,
  output logic     [  NumSrc-1:0][           3:0] reg_qos_in_o,
  output logic     [  NumSrc-1:0][           3:0] reg_qos_out_o,
  input  logic     [  NumSrc-1:0][ TokenBits-1:0] tokens_i,
  // arbitration events of both address channels
  input  logic     [  NumSrc-1:0]                 ar_req_i,
  input  logic     [  NumSrc-1:0][           3:0] ar_qos_i,
  input  logic     [  NumSrc-1:0]                 ar_gnt_i,         // accepted grants
  input  logic     [WaitBits-1:0]                 ar_wait_i,        // wait of the granted source
  input  logic     [  NumSrc-1:0]                 aw_req_i,
  input  logic     [  NumSrc-1:0][           3:0] aw_qos_i,
  input  logic     [  NumSrc-1:0]                 aw_gnt_i,
  input  logic     [WaitBits-1:0]                 aw_wait_i
);

  localparam int unsigned NumClasses = Cfg.NumClasses;
  localparam int unsigned ClassLog2 = $clog2(NumClasses);
  localparam int unsigned SrcIdxBits = $clog2(NumSrc);

  // Register offsets inside the page.
  localparam logic [11:0] OffInfo = 12'h000;
  localparam logic [11:0] OffCtrl = 12'h004;
  localparam logic [11:0] OffAgeLimit = 12'h008;
  localparam logic [3:0] PageSrc = 4'h1;  // 0x100 + 0x10 * source
  localparam logic [3:0] PageClass = 4'h2;  // 0x200 + 0x10 * class
  localparam logic [1:0] SrcCtrl = 2'd0;
  localparam logic [1:0] SrcRate = 2'd1;
  localparam logic [1:0] SrcBucket = 2'd2;
  localparam logic [1:0] ClsGrants = 2'd0;
  localparam logic [1:0] ClsStalls = 2'd1;
  localparam logic [1:0] ClsMaxWait = 2'd2;

  localparam logic [WaitBits-1:0] AgeLimitReset = WaitBits'(64);
  localparam logic [RateBits-1:0] RateReset = RateBits'(256);  // one beat per cycle
  localparam logic [BucketBits-1:0] BucketReset = BucketBits'(16);

  if (NumSrc > 16) begin : gen_src_check
    $fatal(1, "dl_fabric_mst_regs: at most 16 sources fit the register map");
  end

  // The top ClassLog2 bits of AxQOS, inverted, are the class.
  function automatic logic [ClassLog2-1:0] class_of(logic [3:0] qos);
    logic [ClassLog2-1:0] rank;
    rank = ClassLog2'(qos >> (4 - ClassLog2));
    return ClassLog2'(NumClasses - 1) - rank;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------

  logic                  req_hs;
  logic                  wr;
  logic [          31:0] wmask;
  logic [           3:0] sel_page;
  logic [           3:0] sel_idx;
  logic [SrcIdxBits-1:0] sel_src;
  logic [           1:0] sel_reg;
  logic [          11:0] word_offset;
  logic                  hit_src;
  logic                  hit_cls;
  logic                  clear;
  logic [          31:0] rdata;
  logic                  rerr;

  assign reg_req_ready_o = !reg_rsp_valid_o;
  assign req_hs = reg_req_valid_i && reg_req_ready_o;
  assign wr = req_hs && reg_req_i.we;
  assign wmask = {
    {8{reg_req_i.be[3]}}, {8{reg_req_i.be[2]}}, {8{reg_req_i.be[1]}}, {8{reg_req_i.be[0]}}
  };
  // A sub-word access addresses its register by the word; its bytes are selected by be.
  assign word_offset = {reg_req_i.offset[11:2], 2'b00};
  assign sel_page = reg_req_i.offset[11:8];
  assign sel_idx = reg_req_i.offset[7:4];
  assign sel_reg = reg_req_i.offset[3:2];
  assign sel_src = sel_idx[SrcIdxBits-1:0];
  assign hit_src = (sel_page == PageSrc) && (int'(sel_idx) < NumSrc);
  assign hit_cls = (sel_page == PageClass) && (int'(sel_idx) < NumClasses) && (sel_reg != 2'd3);
  assign clear = wr && (word_offset == OffCtrl) && reg_req_i.be[0] && reg_req_i.wdata[0];

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [31:0] mask);
    return (old & ~mask) | (wdata & mask);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : setting_regs
    if (!rst_ni) begin
      age_limit_o   <= AgeLimitReset;
      reg_enable_o  <= '0;
      reg_rate_o    <= {NumSrc{RateReset}};
      reg_bucket_o  <= {NumSrc{BucketReset}};
      reg_qos_in_o  <= QosInReset;
      reg_qos_out_o <= '0;
    end else if (wr) begin
      if (word_offset == OffAgeLimit) begin
        age_limit_o <= WaitBits'(merge(32'(age_limit_o), reg_req_i.wdata, wmask));
      end
      for (int unsigned i = 0; i < NumSrc; i++) begin
        if (hit_src && (sel_idx == 4'(i))) begin
          if ((sel_reg == SrcCtrl) && reg_req_i.be[0]) begin
            reg_enable_o[i] <= reg_req_i.wdata[0];
          end
          if ((sel_reg == SrcCtrl) && reg_req_i.be[1]) begin
            reg_qos_in_o[i]  <= reg_req_i.wdata[11:8];
            reg_qos_out_o[i] <= reg_req_i.wdata[15:12];
          end
          if (sel_reg == SrcRate) begin
            reg_rate_o[i] <= RateBits'(merge(32'(reg_rate_o[i]), reg_req_i.wdata, wmask));
          end
          if (sel_reg == SrcBucket) begin
            reg_bucket_o[i] <= BucketBits'(merge(32'(reg_bucket_o[i]), reg_req_i.wdata, wmask));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-class counters
  // ---------------------------------------------------------------------------------------------

  // Events of the previous cycle, per source.
  logic [  NumSrc-1:0]                ar_req_q;
  logic [  NumSrc-1:0]                ar_gnt_q;
  logic [  NumSrc-1:0][ClassLog2-1:0] ar_class_q;
  logic [WaitBits-1:0]                ar_wait_q;
  logic [  NumSrc-1:0]                aw_req_q;
  logic [  NumSrc-1:0]                aw_gnt_q;
  logic [  NumSrc-1:0][ClassLog2-1:0] aw_class_q;
  logic [WaitBits-1:0]                aw_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : event_ctrl_regs
    if (!rst_ni) begin
      ar_req_q <= '0;
      ar_gnt_q <= '0;
      aw_req_q <= '0;
      aw_gnt_q <= '0;
    end else if (clear) begin
      ar_req_q <= '0;
      ar_gnt_q <= '0;
      aw_req_q <= '0;
      aw_gnt_q <= '0;
    end else begin
      ar_req_q <= ar_req_i;
      ar_gnt_q <= ar_gnt_i;
      aw_req_q <= aw_req_i;
      aw_gnt_q <= aw_gnt_i;
    end
  end

  // Class and wait are read only where the registered request or grant is set.
  always_ff @(posedge clk_i) begin : event_data_regs
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (ar_req_i[i]) begin
        ar_class_q[i] <= class_of(ar_qos_i[i]);
      end
      if (aw_req_i[i]) begin
        aw_class_q[i] <= class_of(aw_qos_i[i]);
      end
    end
    if (|ar_gnt_i) begin
      ar_wait_q <= ar_wait_i;
    end
    if (|aw_gnt_i) begin
      aw_wait_q <= aw_wait_i;
    end
  end

  logic [NumClasses-1:0][        31:0] grants_q;
  logic [NumClasses-1:0][        31:0] stalls_q;
  logic [NumClasses-1:0][WaitBits-1:0] maxwait_q;
  logic [NumClasses-1:0][         1:0] grant_inc;
  logic [NumClasses-1:0]               stall_any;
  logic [ ClassLog2-1:0]               ar_gnt_class;
  logic [ ClassLog2-1:0]               aw_gnt_class;

  always_comb begin : class_events
    ar_gnt_class = '0;
    aw_gnt_class = '0;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (ar_gnt_q[i]) begin
        ar_gnt_class = ar_class_q[i];
      end
      if (aw_gnt_q[i]) begin
        aw_gnt_class = aw_class_q[i];
      end
    end
    for (int unsigned c = 0; c < NumClasses; c++) begin
      grant_inc[c] = 2'((|ar_gnt_q) && (ar_gnt_class == ClassLog2'(c))) +
                     2'((|aw_gnt_q) && (aw_gnt_class == ClassLog2'(c)));
      stall_any[c] = 1'b0;
      for (int unsigned i = 0; i < NumSrc; i++) begin
        stall_any[c] |= ar_req_q[i] && !ar_gnt_q[i] && (ar_class_q[i] == ClassLog2'(c));
        stall_any[c] |= aw_req_q[i] && !aw_gnt_q[i] && (aw_class_q[i] == ClassLog2'(c));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : counter_regs
    if (!rst_ni) begin
      grants_q  <= '0;
      stalls_q  <= '0;
      maxwait_q <= '0;
    end else if (clear) begin
      grants_q  <= '0;
      stalls_q  <= '0;
      maxwait_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        grants_q[c] <= grants_q[c] + 32'(grant_inc[c]);
        if (stall_any[c]) begin
          stalls_q[c] <= stalls_q[c] + 1'b1;
        end
        if ((|ar_gnt_q) && (ar_gnt_class == ClassLog2'(c)) && (ar_wait_q > maxwait_q[c]) &&
            (!(|aw_gnt_q) || (aw_gnt_class != ClassLog2'(c)) || (ar_wait_q >= aw_wait_q))) begin
          maxwait_q[c] <= ar_wait_q;
        end else if ((|aw_gnt_q) && (aw_gnt_class == ClassLog2'(c)) &&
                     (aw_wait_q > maxwait_q[c])) begin
          maxwait_q[c] <= aw_wait_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------

  always_comb begin : read_mux
    rdata = '0;
    rerr  = 1'b0;
    if (word_offset == OffInfo) begin
      rdata = {8'h0, 8'(Cfg.MstDataBits / 8), 5'h0, 3'(NumClasses), 3'h0, 5'(NumSrc)};
    end else if (word_offset == OffCtrl) begin
      rdata = '0;
    end else if (word_offset == OffAgeLimit) begin
      rdata = 32'(age_limit_o);
    end else if (hit_src) begin
      case (sel_reg)
        SrcCtrl:
        rdata = {16'h0, reg_qos_out_o[sel_src], reg_qos_in_o[sel_src], 7'h0, reg_enable_o[sel_src]};
        SrcRate: rdata = 32'(reg_rate_o[sel_src]);
        SrcBucket: rdata = 32'(reg_bucket_o[sel_src]);
        default: rdata = 32'(tokens_i[sel_src]);  // SrcTokens
      endcase
    end else if (hit_cls) begin
      case (sel_reg)
        ClsGrants: rdata = grants_q[sel_idx[ClassLog2-1:0]];
        ClsStalls: rdata = stalls_q[sel_idx[ClassLog2-1:0]];
        ClsMaxWait: rdata = 32'(maxwait_q[sel_idx[ClassLog2-1:0]]);
        default: rdata = '0;
      endcase
    end else begin
      rerr = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : response_ctrl
    if (!rst_ni) begin
      reg_rsp_valid_o <= 1'b0;
    end else if (req_hs) begin
      reg_rsp_valid_o <= 1'b1;
    end else if (reg_rsp_ready_i) begin
      reg_rsp_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : response_payload
    if (req_hs) begin
      reg_rsp_o       <= '0;
      reg_rsp_o.rdata <= reg_req_i.we ? 32'h0 : rdata;
      reg_rsp_o.err   <= rerr;
      reg_rsp_o.src   <= reg_req_i.src;
    end
  end

  // verilator lint_off UNUSED
  logic unused_req;
  assign unused_req = ^{reg_req_i.try_only, reg_req_i.offset[1:0]};
  // verilator lint_on UNUSED

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rsp_valid_o && !reg_rsp_ready_i |=> reg_rsp_valid_o && $stable(
    reg_rsp_o
  ));
  ar_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ar_gnt_i));
  aw_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(aw_gnt_i));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
