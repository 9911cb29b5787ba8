// dma_ctrl_if: reset, the cycle count and the DMA's side outputs (completion events, host
// interrupt) for the DMA unit test bench.
interface dma_ctrl_if (
  input logic clk_i
);
  localparam int unsigned MaxChannels = 4;

  logic                   rst_n;
  logic [8:0]             upper_bits;
  logic [MaxChannels-1:0] event_pulse;
  logic                   irq_host;
  longint                 cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;
endinterface
