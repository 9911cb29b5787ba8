// fpu_seq_random: random operations on fixed seeds, generated one at a time. Operations are
// weighted toward add and the fused forms; operands are biased toward exponent-near pairs (add,
// fused addends near the product: cancellation), products and quotients near the underflow
// threshold, float-to-integer operands near the integer range, and one request in twenty is a
// halfway case. iter_pct percent are divide or square root.
class fpu_seq_random extends fpu_sequence;
  fpu_stim     stim;
  int unsigned total;
  int unsigned made = 0;
  int unsigned iter_pct;

  function new(fpu_stim stim, int unsigned total, int unsigned iter_pct);
    this.stim = stim;
    this.total = total;
    this.iter_pct = iter_pct;
  endfunction

  virtual function int unsigned remaining();
    return total - made;
  endfunction

  function dl_fpu_op_e pick_op();
    int unsigned w = $urandom_range(0, 99);
    if (w < iter_pct) return ($urandom_range(0, 1) == 1) ? FpuDiv : FpuSqrt;
    w = $urandom_range(0, 99);
    if (w < 25) return ($urandom_range(0, 1) == 1) ? FpuAdd : FpuSub;
    if (w < 55) return fpu_op_of(fpu_ref_op_e'($urandom_range(int'(RefMadd), int'(RefNmadd))));
    if (w < 70) return FpuMul;
    return fpu_op_of(fpu_ref_op_e'($urandom_range(int'(RefSgnj), int'(RefCvtSWu))));
  endfunction

  virtual function bit next(ref dl_fpu_req_t r);
    dl_fpu_op_e op;
    fpu_ref_op_e code;
    if (made >= total) return 0;
    made++;
    op = pick_op();
    code = fpu_ref_op(op);
    r = blank(op, $urandom_range(0, 4));
    if ($urandom_range(0, 19) == 0 && !fpu_is_iterative(op)) begin
      stim.halfway_req(r);
      return 1;
    end
    r.a = stim.operand($urandom());
    r.b = stim.operand(r.a);
    r.c = stim.operand(($urandom_range(0, 1) == 1) ? r.a : r.b);
    case (code)
      RefMul, RefDiv: begin
        if ($urandom_range(0, 3) == 0) stim.tiny_pair(code == RefDiv, r.a, r.b);
      end
      RefMadd, RefMsub, RefNmsub, RefNmadd: begin
        if ($urandom_range(0, 3) == 0) stim.tiny_pair(0, r.a, r.b);
        if ($urandom_range(0, 2) == 0) begin
          r.c = stim.cancel_addend(r.a, r.b);
          // the addend's sign as the fused form applies it: cancellation against the product
          if (code inside {RefMsub, RefNmsub}) r.c[31] = !r.c[31];
        end
      end
      RefCvtWS, RefCvtWuS: begin
        if ($urandom_range(0, 1) == 1) r.a = stim.with_exp(127 + $urandom_range(0, 40) - 8);
      end
      RefCvtSW, RefCvtSWu: r.a = stim.int_operand();
      default: ;
    endcase
    return 1;
  endfunction
endclass
