// dl_fabric: the cluster's fabric bridge, both AXI4 ports and their clock crossings. The master
// half (dl_fabric_mst) merges the L1 refill and DMA burst sources and the uncached word sources
// of the core slots and the debug module onto the master port, with ID remap, token-bucket AxQOS
// regulators and per-class counters (register page PageFabric). The slave half (dl_fabric_slv)
// splits slave-port bursts into word accesses on two scratchpad lanes or the register path
// (requester NumCores) and passes work-queue pushes to dl_wq (wq_push_*, push page when
// WqPushPresent). No logic of its own: the two halves share only the clocks and resets.
// Handshakes and latencies are those of the two halves (fabric master and fabric slave port
// documents). The AXI channel structs are declared here from Cfg with DL_CLUSTER_TYPEDEFS; the
// port structs must be the ones that macro declares for the same Cfg (checked by width).
`include "dl_typedef.svh"

module dl_fabric #(
  parameter  dl_pkg::dl_cfg_t        Cfg           = dl_pkg::DlCfgFlowOffload,
  parameter  type                    slv_req_t     = logic,
  parameter  type                    slv_resp_t    = logic,
  parameter  type                    mst_req_t     = logic,
  parameter  type                    mst_resp_t    = logic,
  parameter  type                    src_req_t     = logic,
  parameter  type                    src_resp_t    = logic,
  parameter  type                    data_req_t    = dl_pkg::dl_data_req_t,
  parameter  type                    data_rsp_t    = dl_pkg::dl_data_rsp_t,
  parameter  type                    spm_req_t     = dl_pkg::dl_spm_req_t,
  parameter  type                    spm_rsp_t     = dl_pkg::dl_spm_rsp_t,
  parameter  type                    reg_req_t     = dl_pkg::dl_reg_req_t,
  parameter  type                    reg_rsp_t     = dl_pkg::dl_reg_rsp_t,
  parameter  type                    push_t        = dl_pkg::dl_wq_push_t,
  parameter  logic            [15:0] PagePresent   = 16'h01FF,
  parameter  bit                     WqPushPresent = 1'b0,
  localparam int unsigned            ClsBits       = dl_pkg::ClassBits,
  localparam int unsigned            UpperBits     = Cfg.AxiAddrBits - 31,
  localparam int unsigned            PageIdxBits   = $bits(dl_pkg::dl_page_e)
) (
  // clk_core domain: clock and reset
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  // clk_fabric domain: clock and reset (asserted together with rst_ni)
  input  logic                                         clk_fabric_i,
  input  logic                                         rst_fabric_ni,
  // AXI4 slave port (clk_fabric)
  input  slv_req_t                                     slv_req_i,
  output slv_resp_t                                    slv_resp_o,
  // AXI4 master port (clk_fabric)
  output mst_req_t                                     mst_req_o,
  input  mst_resp_t                                    mst_resp_i,
  // master half: upper AXI address bits of the fabric region, for the word sources
  input  logic      [      UpperBits-1:0]              fabric_upper_bits_i,
  // master half: L1 refill burst source
  input  src_req_t                                     refill_req_i,
  output src_resp_t                                    refill_rsp_o,
  // master half: DMA burst sources
  input  src_req_t  [Cfg.DmaChannels-1:0]              dma_req_i,
  output src_resp_t [Cfg.DmaChannels-1:0]              dma_rsp_o,
  // master half: uncached word sources of the core slots (valid/gnt)
  input  logic      [   Cfg.NumCores-1:0]              core_req_valid_i,
  input  data_req_t [   Cfg.NumCores-1:0]              core_req_i,
  output logic      [   Cfg.NumCores-1:0]              core_gnt_o,
  output logic      [   Cfg.NumCores-1:0]              core_rsp_valid_o,
  output data_rsp_t [   Cfg.NumCores-1:0]              core_rsp_o,
  // master half: the debug module's word source
  input  logic                                         dbg_req_valid_i,
  input  data_req_t                                    dbg_req_i,
  output logic                                         dbg_gnt_o,
  output logic                                         dbg_rsp_valid_o,
  output data_rsp_t                                    dbg_rsp_o,
  // master half: register target (page PageFabric)
  input  logic                                         tgt_req_valid_i,
  input  reg_req_t                                     tgt_req_i,
  output logic                                         tgt_req_ready_o,
  output logic                                         tgt_rsp_valid_o,
  output reg_rsp_t                                     tgt_rsp_o,
  input  logic                                         tgt_rsp_ready_i,
  // slave half: class of a lane access by AxQOS
  input  logic      [               15:0][ClsBits-1:0] axqos_class_map_i,
  // slave half: scratchpad lanes 0 (low word) and 1 (high word)
  output logic      [                1:0]              lane_req_valid_o,
  output spm_req_t  [                1:0]              lane_req_o,
  input  logic      [                1:0]              lane_gnt_i,
  output logic      [                1:0]              lane_cancel_o,
  input  logic      [                1:0]              lane_rsp_valid_i,
  input  spm_rsp_t  [                1:0]              lane_rsp_i,
  // slave half: register-bus requester (src NumCores)
  output logic                                         slv_reg_req_valid_o,
  output reg_req_t                                     slv_reg_req_o,
  output logic      [    PageIdxBits-1:0]              slv_reg_req_page_o,
  input  logic                                         slv_reg_req_ready_i,
  input  logic                                         slv_reg_rsp_valid_i,
  input  reg_rsp_t                                     slv_reg_rsp_i,
  // slave half: work-queue push port (valid/ready, response the cycle after each push)
  output logic                                         wq_push_valid_o,
  output push_t                                        wq_push_o,
  input  logic                                         wq_push_ready_i,
  input  logic                                         wq_push_rsp_valid_i,
  input  logic                                         wq_push_rsp_err_i
);

  `DL_CLUSTER_TYPEDEFS(Cfg)

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_fabric: invalid configuration");
  end
  if (($bits(
      slv_req_t
    ) != $bits(
      dl_slv_req_t
    )) || ($bits(
      slv_resp_t
    ) != $bits(
      dl_slv_resp_t
    )) || ($bits(
      mst_req_t
    ) != $bits(
      dl_mst_req_t
    )) || ($bits(
      mst_resp_t
    ) != $bits(
      dl_mst_resp_t
    )) || ($bits(
      src_req_t
    ) != $bits(
      dl_src_req_t
    )) || ($bits(
      src_resp_t
    ) != $bits(
      dl_src_resp_t
    ))) begin : gen_type_check
    $fatal(1, "dl_fabric: port structs must be those of DL_CLUSTER_TYPEDEFS(Cfg)");
  end

  // ---------------------------------------------------------------------------------------------
  // Master half
  // ---------------------------------------------------------------------------------------------

  dl_fabric_mst #(
    .Cfg       (Cfg),
    .src_req_t (src_req_t),
    .src_resp_t(src_resp_t),
    .mst_req_t (mst_req_t),
    .mst_resp_t(mst_resp_t),
    .aw_chan_t (dl_mst_aw_chan_t),
    .w_chan_t  (dl_mst_w_chan_t),
    .b_chan_t  (dl_mst_b_chan_t),
    .ar_chan_t (dl_mst_ar_chan_t),
    .r_chan_t  (dl_mst_r_chan_t),
    .data_req_t(data_req_t),
    .data_rsp_t(data_rsp_t),
    .reg_req_t (reg_req_t),
    .reg_rsp_t (reg_rsp_t)
  ) u_mst (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .fabric_upper_bits_i(fabric_upper_bits_i),
    .refill_req_i       (refill_req_i),
    .refill_rsp_o       (refill_rsp_o),
    .dma_req_i          (dma_req_i),
    .dma_rsp_o          (dma_rsp_o),
    .core_req_valid_i   (core_req_valid_i),
    .core_req_i         (core_req_i),
    .core_gnt_o         (core_gnt_o),
    .core_rsp_valid_o   (core_rsp_valid_o),
    .core_rsp_o         (core_rsp_o),
    .dbg_req_valid_i    (dbg_req_valid_i),
    .dbg_req_i          (dbg_req_i),
    .dbg_gnt_o          (dbg_gnt_o),
    .dbg_rsp_valid_o    (dbg_rsp_valid_o),
    .dbg_rsp_o          (dbg_rsp_o),
    .reg_req_valid_i    (tgt_req_valid_i),
    .reg_req_i          (tgt_req_i),
    .reg_req_ready_o    (tgt_req_ready_o),
    .reg_rsp_valid_o    (tgt_rsp_valid_o),
    .reg_rsp_o          (tgt_rsp_o),
    .reg_rsp_ready_i    (tgt_rsp_ready_i),
    .clk_fabric_i       (clk_fabric_i),
    .rst_fabric_ni      (rst_fabric_ni),
    .mst_req_o          (mst_req_o),
    .mst_resp_i         (mst_resp_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Slave half
  // ---------------------------------------------------------------------------------------------

  dl_fabric_slv #(
    .Cfg          (Cfg),
    .aw_chan_t    (dl_slv_aw_chan_t),
    .w_chan_t     (dl_slv_w_chan_t),
    .b_chan_t     (dl_slv_b_chan_t),
    .ar_chan_t    (dl_slv_ar_chan_t),
    .r_chan_t     (dl_slv_r_chan_t),
    .slv_req_t    (slv_req_t),
    .slv_resp_t   (slv_resp_t),
    .spm_req_t    (spm_req_t),
    .spm_rsp_t    (spm_rsp_t),
    .reg_req_t    (reg_req_t),
    .reg_rsp_t    (reg_rsp_t),
    .push_t       (push_t),
    .PagePresent  (PagePresent),
    .WqPushPresent(WqPushPresent)
  ) u_slv (
    .clk_fabric_i       (clk_fabric_i),
    .rst_fabric_ni      (rst_fabric_ni),
    .slv_req_i          (slv_req_i),
    .slv_resp_o         (slv_resp_o),
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .axqos_class_map_i  (axqos_class_map_i),
    .lane_req_valid_o   (lane_req_valid_o),
    .lane_req_o         (lane_req_o),
    .lane_gnt_i         (lane_gnt_i),
    .lane_cancel_o      (lane_cancel_o),
    .lane_rsp_valid_i   (lane_rsp_valid_i),
    .lane_rsp_i         (lane_rsp_i),
    .reg_req_valid_o    (slv_reg_req_valid_o),
    .reg_req_o          (slv_reg_req_o),
    .reg_req_page_o     (slv_reg_req_page_o),
    .reg_req_ready_i    (slv_reg_req_ready_i),
    .reg_rsp_valid_i    (slv_reg_rsp_valid_i),
    .reg_rsp_i          (slv_reg_rsp_i),
    .wq_push_valid_o    (wq_push_valid_o),
    .wq_push_o          (wq_push_o),
    .wq_push_ready_i    (wq_push_ready_i),
    .wq_push_rsp_valid_i(wq_push_rsp_valid_i),
    .wq_push_rsp_err_i  (wq_push_rsp_err_i)
  );

endmodule
