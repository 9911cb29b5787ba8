// dl_fabric_slv: the AXI4 slave port of the cluster (64-bit data, INCR bursts). The five
// channels cross from clk_fabric to clk_core through dl_fifo_async (dl_fabric_slv_cdc); in
// clk_core the write engine and the read engine split bursts into word accesses on the two
// scratchpad lanes (lane 0 the low word of a beat) or into register accesses, one word at a time
// on the register path; dl_fabric_slv_mux shares the lanes and the register path between them.
// Holes, pages without a target and the per-core alias page answer DECERR; FIXED and WRAP bursts
// SLVERR (all beats answered, no access). Each direction is serialized: responses leave in the
// order of the address handshakes, so in order per ID. Reads and writes run in parallel.
// Lanes: dl_spm_req_t valid/gnt (cancel tied 0), response the cycle after the grant, class from
// axqos_class_map_i[AxQOS]. Register path: valid/ready, response valid, src = NumCores.
// Work-queue push page (WqPushPresent): each full beat of a write burst is one push to dl_wq
// (valid/ready, response the next cycle); reads of it and narrow beats SLVERR. A burst that
// crosses a 4 KiB boundary is answered SLVERR and performs no access.
// Throughput: one 64-bit beat per core cycle on scratchpad and push bursts without conflicts.
// The microarchitecture is in the fabric slave port document.
module dl_fabric_slv #(
  parameter  dl_pkg::dl_cfg_t        Cfg           = dl_pkg::DlCfgFlowOffload,
  parameter  type                    aw_chan_t     = logic,
  parameter  type                    w_chan_t      = logic,
  parameter  type                    b_chan_t      = logic,
  parameter  type                    ar_chan_t     = logic,
  parameter  type                    r_chan_t      = logic,
  parameter  type                    slv_req_t     = logic,
  parameter  type                    slv_resp_t    = logic,
  parameter  type                    spm_req_t     = dl_pkg::dl_spm_req_t,
  parameter  type                    spm_rsp_t     = dl_pkg::dl_spm_rsp_t,
  parameter  type                    reg_req_t     = dl_pkg::dl_reg_req_t,
  parameter  type                    reg_rsp_t     = dl_pkg::dl_reg_rsp_t,
  parameter  type                    push_t        = dl_pkg::dl_wq_push_t,
  parameter  logic            [15:0] PagePresent   = 16'h01FF,
  parameter  bit                     WqPushPresent = 1'b0,
  localparam int unsigned            ClsBits       = dl_pkg::ClassBits
) (
  // AXI4 slave port, clk_fabric domain
  input  logic                          clk_fabric_i,
  input  logic                          rst_fabric_ni,
  input  slv_req_t                      slv_req_i,
  output slv_resp_t                     slv_resp_o,
  // core clock and reset
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // class of a lane access by AxQOS (cluster control)
  input  logic      [15:0][ClsBits-1:0] axqos_class_map_i,
  // scratchpad lanes 0 (low word) and 1 (high word)
  output logic      [ 1:0]              lane_req_valid_o,
  output spm_req_t  [ 1:0]              lane_req_o,
  input  logic      [ 1:0]              lane_gnt_i,
  output logic      [ 1:0]              lane_cancel_o,
  input  logic      [ 1:0]              lane_rsp_valid_i,
  input  spm_rsp_t  [ 1:0]              lane_rsp_i,
  // register-bus requester port
  output logic                          reg_req_valid_o,
  output reg_req_t                      reg_req_o,
  output logic      [ 7:0]              reg_req_page_o,
  input  logic                          reg_req_ready_i,
  input  logic                          reg_rsp_valid_i,
  input  reg_rsp_t                      reg_rsp_i,
  // work-queue push port (valid/ready, response the cycle after each push)
  output logic                          wq_push_valid_o,
  output push_t                         wq_push_o,
  input  logic                          wq_push_ready_i,
  input  logic                          wq_push_rsp_valid_i,
  input  logic                          wq_push_rsp_err_i
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_fabric_slv: invalid configuration");
  end
  if ($bits(slv_req_i.w.data) != 64) begin : gen_width_check
    $fatal(1, "dl_fabric_slv: the slave port data width must be 64 bits");
  end

  // ---------------------------------------------------------------------------------------------
  // Clock crossing
  // ---------------------------------------------------------------------------------------------

  logic     aw_valid;
  aw_chan_t aw;
  logic     aw_ready;
  logic     w_valid;
  w_chan_t  w;
  logic     w_ready;
  logic     b_valid;
  b_chan_t  b;
  logic     b_ready;
  logic     ar_valid;
  ar_chan_t ar;
  logic     ar_ready;
  logic     r_valid;
  r_chan_t  r;
  logic     r_ready;

  dl_fabric_slv_cdc #(
    .aw_chan_t (aw_chan_t),
    .w_chan_t  (w_chan_t),
    .b_chan_t  (b_chan_t),
    .ar_chan_t (ar_chan_t),
    .r_chan_t  (r_chan_t),
    .slv_req_t (slv_req_t),
    .slv_resp_t(slv_resp_t)
  ) u_cdc (
    .clk_fabric_i (clk_fabric_i),
    .rst_fabric_ni(rst_fabric_ni),
    .slv_req_i    (slv_req_i),
    .slv_resp_o   (slv_resp_o),
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .aw_valid_o   (aw_valid),
    .aw_o         (aw),
    .aw_ready_i   (aw_ready),
    .w_valid_o    (w_valid),
    .w_o          (w),
    .w_ready_i    (w_ready),
    .b_valid_i    (b_valid),
    .b_i          (b),
    .b_ready_o    (b_ready),
    .ar_valid_o   (ar_valid),
    .ar_o         (ar),
    .ar_ready_i   (ar_ready),
    .r_valid_i    (r_valid),
    .r_i          (r),
    .r_ready_o    (r_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------------------------

  logic     [1:0] wr_lane_req_valid;
  spm_req_t [1:0] wr_lane_req;
  logic     [1:0] wr_lane_gnt;
  logic           wr_reg_req_valid;
  reg_req_t       wr_reg_req;
  logic     [7:0] wr_reg_req_page;
  logic           wr_reg_req_ready;
  logic           wr_reg_rsp_valid;
  logic           wr_reg_beat_end;
  logic     [1:0] rd_lane_req_valid;
  spm_req_t [1:0] rd_lane_req;
  logic     [1:0] rd_lane_gnt;
  logic     [1:0] rd_lane_rsp_valid;
  logic           rd_reg_req_valid;
  reg_req_t       rd_reg_req;
  logic     [7:0] rd_reg_req_page;
  logic           rd_reg_req_ready;
  logic           rd_reg_rsp_valid;
  logic           rd_reg_beat_end;

  dl_fabric_slv_wr #(
    .Cfg          (Cfg),
    .aw_chan_t    (aw_chan_t),
    .w_chan_t     (w_chan_t),
    .b_chan_t     (b_chan_t),
    .spm_req_t    (spm_req_t),
    .reg_req_t    (reg_req_t),
    .reg_rsp_t    (reg_rsp_t),
    .push_t       (push_t),
    .PagePresent  (PagePresent),
    .WqPushPresent(WqPushPresent)
  ) u_wr (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .axqos_class_map_i  (axqos_class_map_i),
    .aw_valid_i         (aw_valid),
    .aw_i               (aw),
    .aw_ready_o         (aw_ready),
    .w_valid_i          (w_valid),
    .w_i                (w),
    .w_ready_o          (w_ready),
    .b_valid_o          (b_valid),
    .b_o                (b),
    .b_ready_i          (b_ready),
    .lane_req_valid_o   (wr_lane_req_valid),
    .lane_req_o         (wr_lane_req),
    .lane_gnt_i         (wr_lane_gnt),
    .reg_req_valid_o    (wr_reg_req_valid),
    .reg_req_o          (wr_reg_req),
    .reg_req_page_o     (wr_reg_req_page),
    .reg_req_ready_i    (wr_reg_req_ready),
    .reg_rsp_valid_i    (wr_reg_rsp_valid),
    .reg_rsp_i          (reg_rsp_i),
    .reg_beat_end_o     (wr_reg_beat_end),
    .wq_push_valid_o    (wq_push_valid_o),
    .wq_push_o          (wq_push_o),
    .wq_push_ready_i    (wq_push_ready_i),
    .wq_push_rsp_valid_i(wq_push_rsp_valid_i),
    .wq_push_rsp_err_i  (wq_push_rsp_err_i)
  );

  dl_fabric_slv_rd #(
    .Cfg          (Cfg),
    .ar_chan_t    (ar_chan_t),
    .r_chan_t     (r_chan_t),
    .spm_req_t    (spm_req_t),
    .spm_rsp_t    (spm_rsp_t),
    .reg_req_t    (reg_req_t),
    .reg_rsp_t    (reg_rsp_t),
    .PagePresent  (PagePresent),
    .WqPushPresent(WqPushPresent)
  ) u_rd (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .axqos_class_map_i(axqos_class_map_i),
    .ar_valid_i       (ar_valid),
    .ar_i             (ar),
    .ar_ready_o       (ar_ready),
    .r_valid_o        (r_valid),
    .r_o              (r),
    .r_ready_i        (r_ready),
    .lane_req_valid_o (rd_lane_req_valid),
    .lane_req_o       (rd_lane_req),
    .lane_gnt_i       (rd_lane_gnt),
    .lane_rsp_valid_i (rd_lane_rsp_valid),
    .lane_rsp_i       (lane_rsp_i),
    .reg_req_valid_o  (rd_reg_req_valid),
    .reg_req_o        (rd_reg_req),
    .reg_req_page_o   (rd_reg_req_page),
    .reg_req_ready_i  (rd_reg_req_ready),
    .reg_rsp_valid_i  (rd_reg_rsp_valid),
    .reg_rsp_i        (reg_rsp_i),
    .reg_beat_end_o   (rd_reg_beat_end)
  );

  // ---------------------------------------------------------------------------------------------
  // Lane and register-path sharing
  // ---------------------------------------------------------------------------------------------

  dl_fabric_slv_mux #(
    .spm_req_t(spm_req_t),
    .spm_rsp_t(spm_rsp_t),
    .reg_req_t(reg_req_t),
    .reg_rsp_t(reg_rsp_t)
  ) u_mux (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .wr_lane_req_valid_i(wr_lane_req_valid),
    .wr_lane_req_i      (wr_lane_req),
    .wr_lane_gnt_o      (wr_lane_gnt),
    .wr_reg_req_valid_i (wr_reg_req_valid),
    .wr_reg_req_i       (wr_reg_req),
    .wr_reg_req_page_i  (wr_reg_req_page),
    .wr_reg_req_ready_o (wr_reg_req_ready),
    .wr_reg_rsp_valid_o (wr_reg_rsp_valid),
    .wr_reg_beat_end_i  (wr_reg_beat_end),
    .rd_lane_req_valid_i(rd_lane_req_valid),
    .rd_lane_req_i      (rd_lane_req),
    .rd_lane_gnt_o      (rd_lane_gnt),
    .rd_lane_rsp_valid_o(rd_lane_rsp_valid),
    .rd_reg_req_valid_i (rd_reg_req_valid),
    .rd_reg_req_i       (rd_reg_req),
    .rd_reg_req_page_i  (rd_reg_req_page),
    .rd_reg_req_ready_o (rd_reg_req_ready),
    .rd_reg_rsp_valid_o (rd_reg_rsp_valid),
    .rd_reg_beat_end_i  (rd_reg_beat_end),
    .lane_req_valid_o   (lane_req_valid_o),
    .lane_req_o         (lane_req_o),
    .lane_gnt_i         (lane_gnt_i),
    .lane_cancel_o      (lane_cancel_o),
    .lane_rsp_valid_i   (lane_rsp_valid_i),
    .reg_req_valid_o    (reg_req_valid_o),
    .reg_req_o          (reg_req_o),
    .reg_req_page_o     (reg_req_page_o),
    .reg_req_ready_i    (reg_req_ready_i),
    .reg_rsp_valid_i    (reg_rsp_valid_i)
  );

`ifndef SYNTHESIS
  // AXI rules on the port, clk_fabric domain: the manager's channels (checks of the environment)
  // and the port's own responses hold valid and payload until ready.
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni)
                   slv_req_i.aw_valid && !slv_resp_o.aw_ready |=>
                   slv_req_i.aw_valid && $stable(
    slv_req_i.aw
  ))
  else $error("dl_fabric_slv: AW changed before AWREADY");

  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni)
                   slv_req_i.w_valid && !slv_resp_o.w_ready |=>
                   slv_req_i.w_valid && $stable(
    slv_req_i.w
  ))
  else $error("dl_fabric_slv: W changed before WREADY");

  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni)
                   slv_req_i.ar_valid && !slv_resp_o.ar_ready |=>
                   slv_req_i.ar_valid && $stable(
    slv_req_i.ar
  ))
  else $error("dl_fabric_slv: AR changed before ARREADY");

  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni)
                   slv_resp_o.b_valid && !slv_req_i.b_ready |=>
                   slv_resp_o.b_valid && $stable(
    slv_resp_o.b
  ))
  else $error("dl_fabric_slv: B changed before BREADY");

  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni)
                   slv_resp_o.r_valid && !slv_req_i.r_ready |=>
                   slv_resp_o.r_valid && $stable(
    slv_resp_o.r
  ))
  else $error("dl_fabric_slv: R changed before RREADY");

  // clk_core side: lane grants only to requests, one register access at a time.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_gnt_i & ~lane_req_valid_o) == '0)
  else $error("dl_fabric_slv: lane grant without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reg_req_valid_o && !reg_req_ready_i |=> reg_req_valid_o && $stable(
    reg_req_o
  ) && $stable(
    reg_req_page_o
  ))
  else $error("dl_fabric_slv: register request changed before it was accepted");
`endif

endmodule
