// dl_fabric_regulator: token-bucket regulator of one fabric source, driving its AxQOS.
// Tokens are counted in 1/256 beat (8 fractional bits). Every cycle the bucket gains rate_i and
// is capped at bucket_i beats; each granted burst (AR or AW) takes its beats, down to zero. A
// request is in profile when the bucket holds at least its beats: it then gets qos_in_i, else
// qos_out_i. Disabled (enable_i low), every request is in profile and the bucket stays full.
// Latency: the QoS and the in-profile flags are combinational from the request length and the
// registered bucket; grants take their tokens at the clock edge.
// Timing: the grants arrive late in the cycle (after the arbitration). The next level is
// computed for each of the four grant outcomes (none, AR, AW, both) from the bucket and the
// request lengths, and the grants only select among them at the end.
module dl_fabric_regulator #(
  parameter int unsigned RateBits = 12,  // tokens per cycle, in 1/256 beat
  parameter int unsigned BucketBits = 8,  // bucket size, in beats
  parameter int unsigned FracBits = 8,
  // derived, not to be set
  parameter int unsigned TokenBits = BucketBits + FracBits
) (
  // clock and reset
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // configuration
  input  logic                  enable_i,
  input  logic [  RateBits-1:0] rate_i,
  input  logic [BucketBits-1:0] bucket_i,
  input  logic [           3:0] qos_in_i,
  input  logic [           3:0] qos_out_i,
  // requests of the source: AxLEN (beats - 1) and QoS by channel
  input  logic [           7:0] ar_len_i,
  input  logic [           7:0] aw_len_i,
  output logic [           3:0] ar_qos_o,
  output logic [           3:0] aw_qos_o,
  output logic                  ar_in_profile_o,
  output logic                  aw_in_profile_o,
  // grants this cycle
  input  logic                  ar_gnt_i,
  input  logic                  aw_gnt_i,
  // bucket level, for the registers
  output logic [ TokenBits-1:0] tokens_o
);

  // Whole beats of the level, and a signed width that holds them and minus the sum of two beat
  // counts (down to -512).
  localparam int unsigned IntBits = TokenBits - FracBits;
  localparam int unsigned BeatBits = ((IntBits > 8) ? IntBits : 8) + 3;
  localparam int unsigned SumBits = TokenBits + 1;

  if ((RateBits > TokenBits) || (BucketBits < 1) || (FracBits < 1)) begin : gen_param_check
    $fatal(1, "dl_fabric_regulator: RateBits must fit the level; BucketBits, FracBits >= 1");
  end

  typedef logic [TokenBits-1:0] level_t;
  typedef logic [BeatBits-1:0] beats_t;

  // The level after a grant: max(0, L - 256 beats), given minus the beats (two's complement).
  // The fraction is untouched by a whole-beat subtraction; a negative difference clamps to 0.
  function automatic level_t take_beats(level_t level, beats_t minus_beats);
    beats_t rest;
    rest = BeatBits'(level[TokenBits-1:FracBits]) + minus_beats;
    if (rest[BeatBits-1]) begin
      return '0;
    end
    return {IntBits'(rest), level[FracBits-1:0]};
  endfunction

  level_t               tokens_q;
  logic   [SumBits-1:0] cap;
  logic   [  SumBits:0] headroom;  // cap - rate, signed
  beats_t               ar_minus;  // -(AxLEN + 1) = ~AxLEN
  beats_t               aw_minus;
  beats_t               both_minus;
  level_t [        3:0] after_take;  // by outcome: none, AR, AW, both
  level_t [        3:0] after_fill;
  level_t               tokens_d;
  logic                 ar_in_profile;
  logic                 aw_in_profile;

  assign cap = SumBits'({bucket_i, {FracBits{1'b0}}});
  assign headroom = {1'b0, cap} - (SumBits + 1)'(rate_i);

  // L >= 256 (len + 1) holds exactly when the whole beats of L exceed len: no adder on the
  // request path.
  assign ar_in_profile = !enable_i || (BeatBits'(tokens_q[TokenBits-1:FracBits]) >
                                       BeatBits'(ar_len_i));
  assign aw_in_profile = !enable_i || (BeatBits'(tokens_q[TokenBits-1:FracBits]) >
                                       BeatBits'(aw_len_i));
  assign ar_qos_o = ar_in_profile ? qos_in_i : qos_out_i;
  assign aw_qos_o = aw_in_profile ? qos_in_i : qos_out_i;
  assign ar_in_profile_o = ar_in_profile;
  assign aw_in_profile_o = aw_in_profile;

  // The four outcomes of the cycle, in parallel. The gain saturates at the cap: level + rate >
  // cap exactly when level > cap - rate, which is compared beside the addition.
  assign ar_minus = ~BeatBits'(ar_len_i);
  assign aw_minus = ~BeatBits'(aw_len_i);
  assign both_minus = ar_minus + aw_minus;
  assign after_take[0] = tokens_q;
  assign after_take[1] = take_beats(tokens_q, ar_minus);
  assign after_take[2] = take_beats(tokens_q, aw_minus);
  assign after_take[3] = take_beats(tokens_q, both_minus);

  always_comb begin : bucket_fill
    for (int unsigned k = 0; k < 4; k++) begin
      if (!enable_i || ($signed({2'b00, after_take[k]}) > $signed(headroom))) begin
        after_fill[k] = TokenBits'(cap);
      end else begin
        after_fill[k] = after_take[k] + TokenBits'(rate_i);
      end
    end
  end

  // The late grants select.
  always_comb begin : bucket_select
    case ({
      ar_gnt_i, aw_gnt_i
    })
      2'b10:   tokens_d = after_fill[1];
      2'b01:   tokens_d = after_fill[2];
      2'b11:   tokens_d = after_fill[3];
      default: tokens_d = after_fill[0];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : bucket_regs
    if (!rst_ni) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_d;
    end
  end

  assign tokens_o = tokens_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  tokens_capped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    SumBits'(tokens_q) <= SumBits'({{BucketBits{1'b1}}, {FracBits{1'b0}}}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
