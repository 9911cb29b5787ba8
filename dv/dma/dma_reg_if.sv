// dma_reg_if: the register-target port of the DMA page as the register bus drives it: request
// valid/ready with dl_reg_req_t, response valid/ready with dl_reg_rsp_t. The driver drives after
// the falling edge; the s_* copies are taken at every rising edge for it to read after it.
interface dma_reg_if (
  input logic clk_i,
  input logic rst_ni
);
  logic                req_valid;
  logic                req_ready;
  dl_pkg::dl_reg_req_t req;
  logic                rsp_valid;
  logic                rsp_ready;
  dl_pkg::dl_reg_rsp_t rsp;

  logic                s_rst_n;
  logic                s_req_valid;
  logic                s_req_ready;
  logic                s_rsp_valid;
  logic                s_rsp_ready;
  dl_pkg::dl_reg_rsp_t s_rsp;

  always @(posedge clk_i) begin
    s_rst_n     <= rst_ni;
    s_req_valid <= req_valid;
    s_req_ready <= req_ready;
    s_rsp_valid <= rsp_valid;
    s_rsp_ready <= rsp_ready;
    s_rsp       <= rsp;
  end
endinterface
