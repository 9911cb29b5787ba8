// dl_onehot_to_bin: one-hot to binary encoder. bin_o is the index of the set bit of onehot_i,
// 0 when no bit is set; each output bit is the OR of the input bits whose index has that bit
// set (with several bits set, bin_o is the OR of their indices, which the assertion forbids).
// Latency: combinational. No handshake. clk_i and rst_ni serve the assertion only (sampled at
// the clock edge once reset is released: the input is the user's state, undefined before reset).
module dl_onehot_to_bin #(
  parameter int unsigned Width = 4
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic [                            Width-1:0] onehot_i,
  output logic [((Width > 1) ? $clog2(Width) : 1)-1:0] bin_o
);

  if (Width < 1) begin : gen_width_check
    $fatal(1, "dl_onehot_to_bin: Width must be at least 1");
  end

  localparam int unsigned BinBits = (Width > 1) ? $clog2(Width) : 1;

  // Constant mask per output bit: the input positions whose index has that bit set.
  for (genvar j = 0; j < BinBits; j++) begin : gen_bit
    logic [Width-1:0] index_mask;
    for (genvar i = 0; i < Width; i++) begin : gen_mask
      assign index_mask[i] = ((i >> j) & 1) == 1;
    end
    assign bin_o[j] = |(onehot_i & index_mask);
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(onehot_i))
  else $error("dl_onehot_to_bin: more than one bit set");
`endif

endmodule
