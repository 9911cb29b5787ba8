// slv_core_if: the clk_core side of the slave port under test: its two scratchpad lanes, its
// register requester port and its work-queue push port, the lane models' drive (grant enable, response), the AxQOS class map
// and both resets. The s_* copies are taken at every rising edge of clk_i: models read them after
// the edge and drive the live signals for the next edge.
interface slv_core_if (
    input logic clk_i
);
  logic                       rst_n;        // core reset, driven by the test
  logic                       rst_fab_n;    // fabric reset, driven by the test
  logic                       use_spm;      // lanes served by dl_spm instead of the lane model
  logic [15:0][1:0]           axqos_map;
  // lanes as the slave port sees them
  logic [1:0]                 lane_req_valid;
  dl_pkg::dl_spm_req_t [1:0]  lane_req;
  logic [1:0]                 lane_gnt;
  logic [1:0]                 lane_cancel;
  logic [1:0]                 lane_rsp_valid;
  dl_pkg::dl_spm_rsp_t [1:0]  lane_rsp;
  // lane model drive
  logic [1:0]                 model_gnt_en;
  logic [1:0]                 model_rsp_valid;
  dl_pkg::dl_spm_rsp_t [1:0]  model_rsp;
  // register requester port
  logic                       reg_req_valid;
  dl_pkg::dl_reg_req_t        reg_req;
  logic [7:0]                 reg_req_page;
  logic                       reg_req_ready;
  logic                       reg_rsp_valid;
  dl_pkg::dl_reg_rsp_t        reg_rsp;
  // work-queue push port
  logic                       push_valid;
  dl_pkg::dl_wq_push_t        push;
  logic                       push_ready;
  logic                       push_rsp_valid;
  logic                       push_rsp_err;

  // values at the last rising edge
  logic                       s_rst_n;
  logic [1:0]                 s_lane_req_valid;
  dl_pkg::dl_spm_req_t [1:0]  s_lane_req;
  logic [1:0]                 s_lane_gnt;
  logic [1:0]                 s_lane_cancel;
  logic [1:0]                 s_lane_rsp_valid;
  dl_pkg::dl_spm_rsp_t [1:0]  s_lane_rsp;
  logic                       s_reg_req_valid;
  dl_pkg::dl_reg_req_t        s_reg_req;
  logic [7:0]                 s_reg_req_page;
  logic                       s_reg_req_ready;
  logic                       s_push_valid;
  dl_pkg::dl_wq_push_t        s_push;
  logic                       s_push_ready;

  always @(posedge clk_i) begin
    s_rst_n          <= rst_n;
    s_lane_req_valid <= lane_req_valid;
    s_lane_req       <= lane_req;
    s_lane_gnt       <= lane_gnt;
    s_lane_cancel    <= lane_cancel;
    s_lane_rsp_valid <= lane_rsp_valid;
    s_lane_rsp       <= lane_rsp;
    s_reg_req_valid  <= reg_req_valid;
    s_reg_req        <= reg_req;
    s_reg_req_page   <= reg_req_page;
    s_reg_req_ready  <= reg_req_ready;
    s_push_valid     <= push_valid;
    s_push           <= push;
    s_push_ready     <= push_ready;
  end
endinterface
