// top_dma_if: the DMA unit's boundary in tb_top for the DMA tests (top_test_dma*.svh): the
// completion events, the host interrupt source, the AR and W handshakes of each channel's
// fabric burst source and the granted words of each DMA scratchpad word port, on clk_core,
// sized for the largest configuration (unused positions 0). The s_* copies are taken at every
// rising edge for the tests to read after it.
interface top_dma_if (
    input logic clk_i
);
  localparam int unsigned MaxChannels = 4;
  localparam int unsigned MaxPorts = 4;

  logic [MaxChannels-1:0] event_pulse;
  logic                   irq;
  logic [MaxChannels-1:0] ar_valid;
  logic [MaxChannels-1:0] ar_hs;
  logic [MaxChannels-1:0] w_hs;
  logic [MaxPorts-1:0]    spm_wr;  // a write word granted on the port
  logic [MaxPorts-1:0]    spm_rd;  // a read word granted on the port

  logic [MaxChannels-1:0] s_event_pulse;
  logic [MaxChannels-1:0] s_ar_valid;
  logic [MaxChannels-1:0] s_ar_hs;
  logic [MaxChannels-1:0] s_w_hs;
  logic [MaxPorts-1:0]    s_spm_wr;
  logic [MaxPorts-1:0]    s_spm_rd;

  always @(posedge clk_i) begin
    s_event_pulse <= event_pulse;
    s_ar_valid    <= ar_valid;
    s_ar_hs       <= ar_hs;
    s_w_hs        <= w_hs;
    s_spm_wr      <= spm_wr;
    s_spm_rd      <= spm_rd;
  end
endinterface
