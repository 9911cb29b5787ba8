// ev_if: the event unit's ports that its unit bench drives and samples (clk_core): the event
// page's target port, the event lines and the interrupt outputs. The test works at the falling
// edge; s_* are the unit's outputs as it drove them at the last rising edge.
interface ev_if #(
  parameter int unsigned NumCores    = 3,
  parameter int unsigned DmaChannels = 1,
  parameter int unsigned NumQueues   = 2,
  parameter int unsigned GroupSlots  = 1
) (
  input logic clk_i,
  input logic rst_ni
);
  logic                                  req_valid;
  logic                                  req_ready;
  dl_pkg::dl_reg_req_t                   req;
  logic                                  req_alias;
  logic                                  rsp_valid;
  logic                                  rsp_ready;
  dl_pkg::dl_reg_rsp_t                   rsp;
  logic                [DmaChannels-1:0] dma_event;
  logic                [  NumQueues-1:0] wq_event;
  logic                [ GroupSlots-1:0] group_event;
  dl_pkg::dl_irq_t     [   NumCores-1:0] irq;
  logic                                  irq_host;
  longint                                cycle;

  logic                                  s_req_ready;
  logic                                  s_rsp_valid;
  dl_pkg::dl_reg_rsp_t                   s_rsp;

  always @(posedge clk_i) begin
    cycle       <= rst_ni ? cycle + 1 : 0;
    s_req_ready <= req_ready;
    s_rsp_valid <= rsp_valid;
    s_rsp       <= rsp;
  end

  initial begin
    cycle       = 0;
    req_valid   = 1'b0;
    req         = '0;
    req_alias   = 1'b0;
    rsp_ready   = 1'b0;
    dma_event   = '0;
    wq_event    = '0;
    group_event = '0;
  end
endinterface
