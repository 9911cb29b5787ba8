// dl_fpu_fma: the fused multiply-add datapath of dl_fpu, shared by add, subtract, multiply and
// the four fused operations, in four stages, three of them ending in this module's registers:
// stage 1 (dl_fpu_fma_align, from the request): carry-save product, addend alignment, exponents,
// special result; stage 2 (dl_fpu_fma_add): carry-propagate sums and the leading-zero count;
// stage 3 (dl_fpu_fma_norm): normalization shift; stage 4 (here, into dl_fpu's result
// register): rounding (dl_fpu_round), the special-value select and the flags.
// Latency: en_i[0] loads the stage-1 register from the request, en_i[1] stage 2, en_i[2]
// stage 3; result_o / flags_o are the stage-4 values of the stage-3 register. No handshake;
// dl_fpu keeps the valid bits.
module dl_fpu_fma
  import dl_fpu_pkg::*;
(
  input  logic                      clk_i,
  // stage load enables
  input  logic       [         2:0] en_i,
  // operation in stage 0 (the request)
  input  dl_fpu_op_e                op_i,
  input  logic       [  RmBits-1:0] rm_i,
  input  logic       [        31:0] a_i,
  input  logic       [        31:0] b_i,
  input  logic       [        31:0] c_i,
  // stage-4 result
  output logic       [        31:0] result_o,
  output logic       [FlagBits-1:0] flags_o
);

  dl_fpu_fma_s1_t s1_d;
  dl_fpu_fma_s1_t s1_q;
  dl_fpu_fma_s2_t s2_d;
  dl_fpu_fma_s2_t s2_q;
  dl_fpu_fma_s3_t s3_d;
  dl_fpu_fma_s3_t s3_q;

  dl_fpu_fma_align i_align (
    .op_i(op_i),
    .rm_i(rm_i),
    .a_i (a_i),
    .b_i (b_i),
    .c_i (c_i),
    .s1_o(s1_d)
  );

  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      s1_q <= s1_d;
    end
  end

  dl_fpu_fma_add i_add (
    .s1_i(s1_q),
    .s2_o(s2_d)
  );

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      s2_q <= s2_d;
    end
  end

  dl_fpu_fma_norm i_norm (
    .s2_i(s2_q),
    .s3_o(s3_d)
  );

  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      s3_q <= s3_d;
    end
  end

  // Stage 4: rounding; a special result has no rounding flags.
  logic [31:0] rounded;
  logic        overflow;
  logic        underflow;
  logic        inexact;

  dl_fpu_round i_round (
    .sign_i     (s3_q.sign),
    .exp_i      (s3_q.exp),
    .sig_i      (s3_q.sig),
    .round_i    (s3_q.round),
    .round2_i   (s3_q.round2),
    .sticky_i   (s3_q.sticky),
    .rm_i       (s3_q.rm),
    .result_o   (rounded),
    .overflow_o (overflow),
    .underflow_o(underflow),
    .inexact_o  (inexact)
  );

  assign result_o = s3_q.special ? s3_q.special_value : rounded;
  assign flags_o  = s3_q.special ? {s3_q.special_nv, 4'b0000}
                                 : {2'b00, overflow, underflow, inexact};

endmodule
