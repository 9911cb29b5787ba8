// fpu_stim: operand generators of the FPU bench. special() draws from the directed special
// values (zeros, subnormals, smallest and largest normals, infinities, quiet and signaling NaNs,
// values at the overflow and underflow thresholds, halfway cases); near() biases toward
// exponents close to another operand's (alignment and cancellation in add and the fused forms);
// tiny_pair() toward products and quotients near the underflow threshold; halfway_req() builds
// operations whose exact result lies halfway between two binary32 numbers.
class fpu_stim;
  // Directed special values (binary32).
  static logic [31:0] specials[$] = '{
    32'h0000_0000, 32'h8000_0000,  // +0, -0
    32'h0000_0001, 32'h8000_0001,  // smallest subnormals
    32'h0040_0000, 32'h807f_ffff,  // subnormals: middle, largest
    32'h007f_ffff, 32'h0080_0000,  // largest subnormal, smallest normal
    32'h8080_0000, 32'h0080_0001,
    32'h7f7f_ffff, 32'hff7f_ffff,  // largest normals
    32'h7f00_0000, 32'h7eff_ffff,  // doubling overflows / does not
    32'h7f80_0000, 32'hff80_0000,  // infinities
    32'h7fc0_0000, 32'hffc0_0001,  // quiet NaNs
    32'h7f80_0001, 32'hffa0_0000,  // signaling NaNs
    32'h3f80_0000, 32'hbf80_0000,  // +-1
    32'h3f80_0001, 32'h3f7f_ffff,  // 1 + ulp, 1 - ulp/2
    32'h3f00_0000, 32'h3fc0_0000,  // 0.5, 1.5
    32'h4020_0000, 32'hc060_0000,  // 2.5, -3.5
    32'h3380_0000, 32'h3400_0000,  // 2^-24 (half an ulp of 1), 2^-23
    32'h5f80_0000, 32'h1f80_0000,  // 2^64 (squares overflow), 2^-64 (squares underflow)
    32'h2000_0000, 32'h0c00_0000,  // 2^-63, 2^-103
    32'h4b00_0000, 32'h4b7f_ffff,  // 2^23, 2^24 - 1
    32'h4eff_ffff, 32'h4f00_0000,  // below 2^31, 2^31
    32'hcf00_0000, 32'hcf00_0001,  // -2^31, below -2^31
    32'h4f80_0000, 32'h4f7f_ffff,  // 2^32, below 2^32
    32'h3eff_ffff, 32'hbf00_0000   // below 0.5, -0.5
  };
  // Integer operands of the conversions to float (ties at 2^24 and above, extremes).
  static logic [31:0] int_specials[$] = '{
    32'h0000_0000, 32'h0000_0001, 32'hffff_ffff, 32'h7fff_ffff, 32'h8000_0000,
    32'h00ff_ffff, 32'h0100_0000, 32'h0100_0001, 32'h0100_0003, 32'h0200_0002,
    32'h0200_0006, 32'hfeff_ffff, 32'hff00_0001, 32'h7fff_ff80, 32'h7fff_ffc0,
    32'h8000_0040, 32'hffff_ff80, 32'h0000_0100, 32'h0300_0001, 32'h8000_0001
  };

  function logic [31:0] special();
    return specials[$urandom_range(0, specials.size() - 1)];
  endfunction

  function logic [31:0] int_special();
    return int_specials[$urandom_range(0, int_specials.size() - 1)];
  endfunction

  // A binary32 with the given biased exponent (clamped to 0 .. 254), random sign and fraction.
  function logic [31:0] with_exp(int exp_biased);
    if (exp_biased < 0) exp_biased = 0;
    if (exp_biased > 254) exp_biased = 254;
    return {1'($urandom()), 8'(exp_biased), 23'($urandom())};
  endfunction

  // An exponent within +-3 of x's.
  function logic [31:0] near(logic [31:0] x);
    return with_exp(int'(x[30:23]) + $urandom_range(0, 6) - 3);
  endfunction

  // A random operand: specials, exponent-near, few fraction bits, tiny, or random bits.
  function logic [31:0] operand(logic [31:0] like);
    case ($urandom_range(0, 15))
      0, 1: return special();
      2, 3, 4, 5: return near(like);
      6, 7: return {$urandom_range(0, 1) == 1, 8'($urandom()), 23'(($urandom() & 7) <<
                                                                  $urandom_range(0, 20))};
      8, 9: return {1'($urandom()), 8'($urandom_range(0, 2)), 23'($urandom())};
      default: return $urandom();
    endcase
  endfunction

  function logic [31:0] int_operand();
    case ($urandom_range(0, 7))
      0, 1: return int_special();
      2, 3: return $urandom() >> $urandom_range(0, 31);
      4: return -($urandom() >> $urandom_range(0, 31));
      default: return $urandom();
    endcase
  endfunction

  // a and b whose product (quotient when div) lies near 2^-126 .. 2^-150 (underflow).
  function void tiny_pair(bit div, output logic [31:0] a, output logic [31:0] b);
    int ea = $urandom_range(1, 254);
    int target = $urandom_range(0, 28) - 24;  // the result's biased exponent, -24 .. 4
    a = with_exp(ea);
    // product: ea + eb - 127 = target; quotient: ea - eb + 127 = target
    b = with_exp(div ? ea + 127 - target : target + 127 - ea);
  endfunction

  // c close to -(a * b): cancellation in the fused forms.
  function logic [31:0] cancel_addend(logic [31:0] a, logic [31:0] b);
    logic [31:0] c = with_exp(int'(a[30:23]) + int'(b[30:23]) - 127 + $urandom_range(0, 4) - 2);
    c[31] = !(a[31] ^ b[31]);
    return c;
  endfunction

  // An operation whose exact result is halfway between two binary32 values (or, for
  // float-to-int conversions, halfway between two integers): a tie for RNE and RMM.
  function void halfway_req(ref dl_fpu_req_t r);
    int e = $urandom_range(30, 220);
    logic [31:0] x = {1'($urandom()), 8'(e), 23'($urandom())};
    logic [31:0] half_ulp = {1'($urandom()), 8'(e - 24), 23'h0};  // 2^(e - 127 - 24)
    case ($urandom_range(0, 4))
      0: begin  // x + half an ulp of x
        r.op = ($urandom_range(0, 1) == 1) ? FpuAdd : FpuSub;
        r.a = x;
        r.b = half_ulp;
      end
      1: begin  // x * 1 + half an ulp, fused
        r.op = fpu_op_of(fpu_ref_op_e'($urandom_range(int'(RefMadd), int'(RefNmadd))));
        r.a = x;
        r.b = 32'h3f80_0000;
        r.c = half_ulp;
      end
      2: begin  // a 25-bit odd integer: halfway between two 24-bit significands
        r.op = ($urandom_range(0, 1) == 1) ? FpuCvtSW : FpuCvtSWu;
        r.a = ((($urandom() & 32'h00ff_ffff) | 32'h0100_0000) | 32'h1) << $urandom_range(0, 6);
      end
      3: begin  // (2k + 1) / 2 = k + 0.5 to an integer
        int unsigned n = (($urandom() >> $urandom_range(8, 31)) << 1) | 1;  // odd, < 2^24
        int p = 0;
        for (int i = 0; i < 24; i++) if (n[i]) p = i;
        r.op = ($urandom_range(0, 1) == 1) ? FpuCvtWS : FpuCvtWuS;
        r.a = {$urandom_range(0, 3) == 0, 8'(p - 1 + 127), 23'(n << (23 - p))};
      end
      default: begin  // a product with a 25-bit significand ending in a half: (2m+1) * 2^k
        r.op = FpuMul;
        r.a = {1'($urandom()), 8'(e), 23'($urandom()) | 23'h1};
        r.b = 32'h3fc0_0000;  // 1.5: m * 1.5 needs 25 bits when m is odd
      end
    endcase
  endfunction
endclass
