// wq_if: the work-queue dispatcher's ports that its register bench drives and samples
// (clk_core): the register target port, the push port and its responses, the event lines and
// the host interrupt. The test works at the falling edge; s_* are the unit's outputs as it drove
// them at the last rising edge.
interface wq_if #(
  parameter int unsigned NumQueues = 2
) (
  input logic clk_i,
  input logic rst_ni
);
  logic                                req_valid;
  logic                                req_ready;
  dl_pkg::dl_reg_req_t                 req;
  logic                                req_alias;
  logic                                rsp_valid;
  logic                                rsp_ready;
  dl_pkg::dl_reg_rsp_t                 rsp;
  logic                                push_valid;
  dl_pkg::dl_wq_push_t                 push;
  logic                                push_ready;
  logic                                push_rsp_valid;
  logic                                push_rsp_err;
  logic                [NumQueues-1:0] event_line;
  logic                                irq_host;
  longint                              cycle;

  logic                                s_req_ready;
  logic                                s_rsp_valid;
  dl_pkg::dl_reg_rsp_t                 s_rsp;
  logic                                s_push_ready;
  logic                                s_push_rsp_valid;
  logic                                s_push_rsp_err;

  always @(posedge clk_i) begin
    cycle            <= rst_ni ? cycle + 1 : 0;
    s_req_ready      <= req_ready;
    s_rsp_valid      <= rsp_valid;
    s_rsp            <= rsp;
    s_push_ready     <= push_ready;
    s_push_rsp_valid <= push_rsp_valid;
    s_push_rsp_err   <= push_rsp_err;
  end

  initial begin
    cycle      = 0;
    req_valid  = 1'b0;
    req        = '0;
    req_alias  = 1'b0;
    rsp_ready  = 1'b0;
    push_valid = 1'b0;
    push       = '0;
  end
endinterface
