// dl_debug_bus: the debug module's bus master. One word access at a time (byte address, byte
// enables, data in the byte lanes of the word) is registered when taken and sent, by the
// address region of the core view, to the scratchpad (through the slave-lane merge; valid/gnt,
// response one cycle after the grant), to the register bus as requester RegSrcDebug (valid/
// ready, one response; try_only set, so a blocking register answers at once), or to the fabric
// master's debug word source (valid/gnt, one response). A hole is answered with err without an
// access. The response (rsp_valid_o, one cycle) is registered.
// Latency: the request leaves the cycle after it is taken; the response the cycle after the
// path's. Handshakes: requester side valid/ready (ready while idle) and a response valid.
module dl_debug_bus #(
  parameter  dl_pkg::dl_cfg_t Cfg         = dl_pkg::DlCfgFlowOffload,
  parameter  type             spm_req_t   = dl_pkg::dl_spm_req_t,
  parameter  type             spm_rsp_t   = dl_pkg::dl_spm_rsp_t,
  parameter  type             reg_req_t   = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t   = dl_pkg::dl_reg_rsp_t,
  parameter  type             data_req_t  = dl_pkg::dl_data_req_t,
  parameter  type             data_rsp_t  = dl_pkg::dl_data_rsp_t,
  localparam int unsigned     PageIdxBits = 8
) (
  // clock and reset
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  // access from the command engine
  input  logic                                     req_valid_i,
  output logic                                     req_ready_o,
  input  dl_debug_pkg::bus_req_t                   req_i,
  output logic                                     rsp_valid_o,
  output dl_debug_pkg::bus_rsp_t                   rsp_o,
  // scratchpad (into the slave-lane merge)
  output logic                                     spm_req_valid_o,
  output spm_req_t                                 spm_req_o,
  input  logic                                     spm_gnt_i,
  input  logic                                     spm_rsp_valid_i,
  input  spm_rsp_t                                 spm_rsp_i,
  // register bus requester
  output logic                                     reg_req_valid_o,
  output reg_req_t                                 reg_req_o,
  output logic                   [PageIdxBits-1:0] reg_req_page_o,
  input  logic                                     reg_req_ready_i,
  input  logic                                     reg_rsp_valid_i,
  input  reg_rsp_t                                 reg_rsp_i,
  // fabric master's debug word source
  output logic                                     fab_req_valid_o,
  output data_req_t                                fab_req_o,
  input  logic                                     fab_gnt_i,
  input  logic                                     fab_rsp_valid_i,
  input  data_rsp_t                                fab_rsp_i
);

  import dl_pkg::*;

  if (!dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_debug_bus: invalid configuration");
  end

  // The debug module's scratchpad accesses take a normal class (not urgent): they are rare and
  // the lane merge serves them in turn with the slave lane.
  localparam logic [ClassBits-1:0] DebugClass = ClassBits'(1);
  localparam logic [RegSrcBits-1:0] RegSrcDebug = RegSrcBits'(Cfg.NumCores + 2);

  typedef enum logic [2:0] {
    BusIdle,
    BusReq,   // the request is offered on its path
    BusWait,  // waiting for the path's response
    BusHole,  // answering a hole with err
    BusRsp    // rsp_valid_o
  } bus_state_e;

  bus_state_e                    state_q;
  bus_state_e                    state_d;
  dl_debug_pkg::bus_req_t        req_q;
  dl_region_e                    region_q;
  dl_region_e                    region;
  logic                   [31:0] rdata_q;
  logic                          err_q;

  logic                          path_accept;  // the path took the request this cycle
  logic                          path_rsp;  // the path answers this cycle
  logic                   [31:0] path_rdata;
  logic                          path_err;

  assign region      = dl_decode_region(Cfg, req_i.addr);
  assign req_ready_o = (state_q == BusIdle);

  always_comb begin : proc_path
    path_accept = 1'b0;
    path_rsp    = 1'b0;
    path_rdata  = '0;
    path_err    = 1'b0;
    case (region_q)
      RegionSpm: begin
        path_accept = spm_gnt_i;
        path_rsp    = spm_rsp_valid_i;
        path_rdata  = spm_rsp_i.rdata;
        path_err    = spm_rsp_i.err;
      end
      RegionPeriph: begin
        path_accept = reg_req_ready_i;
        path_rsp    = reg_rsp_valid_i;
        path_rdata  = reg_rsp_i.rdata;
        path_err    = reg_rsp_i.err;
      end
      RegionFabric: begin
        path_accept = fab_gnt_i;
        path_rsp    = fab_rsp_valid_i;
        path_rdata  = fab_rsp_i.rdata;
        path_err    = fab_rsp_i.err;
      end
      default: begin
        path_accept = 1'b0;
      end
    endcase
  end

  always_comb begin : proc_next
    state_d = state_q;
    case (state_q)
      BusIdle: begin
        if (req_valid_i) begin
          state_d = (region == RegionHole) ? BusHole : BusReq;
        end
      end
      BusReq: begin
        // The scratchpad answers the cycle after its grant, the others later.
        if (path_accept) begin
          state_d = BusWait;
        end
      end
      BusWait: begin
        if (path_rsp) begin
          state_d = BusRsp;
        end
      end
      BusHole: state_d = BusRsp;
      BusRsp:  state_d = BusIdle;
      default: state_d = BusIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      state_q <= BusIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_capture
    if ((state_q == BusIdle) && req_valid_i) begin
      req_q    <= req_i;
      region_q <= region;
    end
    if ((state_q == BusWait) && path_rsp) begin
      rdata_q <= path_rdata;
      err_q   <= path_err;
    end else if (state_q == BusHole) begin
      rdata_q <= '0;
      err_q   <= 1'b1;
    end
  end

  // The register bus answers only its requester: the response's src is RegSrcDebug (asserted).
  logic unused_rsp_src;
  assign unused_rsp_src = ^reg_rsp_i.src;

  assign rsp_valid_o = (state_q == BusRsp);
  assign rsp_o.rdata = rdata_q;
  assign rsp_o.err = err_q;

  // ---------------------------------------------------------------------------------------------
  // Path requests, from the registered access
  // ---------------------------------------------------------------------------------------------

  data_req_t word_req;
  always_comb begin : proc_word_req
    word_req       = '0;
    word_req.addr  = req_q.addr;
    word_req.we    = req_q.we;
    word_req.be    = req_q.be;
    word_req.wdata = req_q.wdata;
    word_req.amo   = AmoNone;
  end

  always_comb begin : proc_spm_req
    spm_req_valid_o     = (state_q == BusReq) && (region_q == RegionSpm);
    spm_req_o           = '0;
    spm_req_o.req       = word_req;
    spm_req_o.qos_class = DebugClass;
  end

  always_comb begin : proc_reg_req
    reg_req_valid_o    = (state_q == BusReq) && (region_q == RegionPeriph);
    reg_req_o          = '0;
    reg_req_o.offset   = req_q.addr[PageBits-1:0];
    reg_req_o.we       = req_q.we;
    reg_req_o.be       = req_q.be;
    reg_req_o.wdata    = req_q.wdata;
    reg_req_o.src      = RegSrcDebug;
    reg_req_o.try_only = 1'b1;
    reg_req_page_o     = req_q.addr[PageBits+:PageIdxBits];
  end

  always_comb begin : proc_fab_req
    fab_req_valid_o = (state_q == BusReq) && (region_q == RegionFabric);
    fab_req_o       = word_req;
  end

`ifndef SYNTHESIS
  a_one_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    {spm_req_valid_o, reg_req_valid_o, fab_req_valid_o}
  ));
  a_spm_rsp_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_req_valid_o && spm_gnt_i |=> spm_rsp_valid_i);
  a_reg_rsp_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_rsp_valid_i |-> reg_rsp_i.src == RegSrcDebug);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spm_rsp_valid_i || fab_rsp_valid_i || reg_rsp_valid_i |-> state_q == BusWait);
`endif

endmodule
