// dma_spm_if: the DMA word ports into the scratchpad (dl_spm requester side, valid/gnt in the
// same cycle, cancel, response exactly one cycle after the grant), sized for the largest
// configuration. The port model (dma_spm_port_model) drives gnt_allow and the responses after
// the falling edge; the grant is req_valid AND gnt_allow, formed combinationally in the test
// bench top. The s_* copies are taken at every rising edge for the model to read after it.
interface dma_spm_if (
  input logic clk_i,
  input logic rst_ni
);
  localparam int unsigned MaxPorts = 4;

  logic                [MaxPorts-1:0] req_valid;
  dl_pkg::dl_spm_req_t [MaxPorts-1:0] req;
  logic                [MaxPorts-1:0] cancel;
  logic                [MaxPorts-1:0] gnt;
  logic                [MaxPorts-1:0] gnt_allow;
  logic                [MaxPorts-1:0] rsp_valid;
  dl_pkg::dl_spm_rsp_t [MaxPorts-1:0] rsp;

  logic                               s_rst_n;
  logic                [MaxPorts-1:0] s_req_valid;
  dl_pkg::dl_spm_req_t [MaxPorts-1:0] s_req;
  logic                [MaxPorts-1:0] s_cancel;
  logic                [MaxPorts-1:0] s_gnt;

  assign gnt = req_valid & gnt_allow;

  always @(posedge clk_i) begin
    s_rst_n     <= rst_ni;
    s_req_valid <= req_valid;
    s_req       <= req;
    s_cancel    <= cancel;
    s_gnt       <= gnt;
  end
endinterface
