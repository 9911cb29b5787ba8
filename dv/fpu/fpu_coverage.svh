// fpu_coverage: functional coverage of the FPU bench, sampled by the scoreboard for every result
// taken, from the reference's view of the operation (reference operation code, rounding mode,
// flags, fclass classes of the operands and of the result). Every bin is reachable:
//   cg_op_rm        operation x rounding mode (every operation receives every mode)
//   cg_flag_fma     multiply, the four fused forms, divide x mode x NV, OF, UF, NX
//   cg_flag_add     add, subtract x mode x NV, OF, NX (an inexact tiny sum does not exist)
//   cg_flag_dz      divide by zero x mode
//   cg_flag_sqrt    square root x mode x NV, NX
//   cg_flag_to_int  float-to-integer conversions x mode x NV, NX
//   cg_flag_to_fp   integer-to-float conversions x mode x NX
//   cg_flag_cmp     min, max, compares x NV
//   cg_class_a/b/c  operation x the class of operand a (float operands), b, c (fused forms)
//   cg_class_res    add, subtract, multiply, fused forms, divide x the class of the result
//                   (every class but the signaling NaN, which no arithmetic result is)
// The bins go into the run's coverage file; nothing here passes or fails a test.
class fpu_coverage;
  localparam int FlagNx = 0;
  localparam int FlagUf = 1;
  localparam int FlagOf = 2;
  localparam int FlagDz = 3;
  localparam int FlagNv = 4;

  covergroup cg_op_rm with function sample (int op, int rm);
    cp_op: coverpoint op {bins op[] = {[0 : RefNumOps - 1]};}
    cp_rm: coverpoint rm {bins rm[] = {[0 : 4]};}
    x_op_rm: cross cp_op, cp_rm;
  endgroup

  covergroup cg_flag_fma with function sample (int op, int rm, int flag);
    cp_op: coverpoint op {
      bins mul = {RefMul};
      bins madd = {RefMadd};
      bins msub = {RefMsub};
      bins nmsub = {RefNmsub};
      bins nmadd = {RefNmadd};
      bins div = {RefDiv};
    }
    cp_rm: coverpoint rm {bins rm[] = {[0 : 4]};}
    cp_flag: coverpoint flag {
      bins nv = {FlagNv};
      bins of = {FlagOf};
      bins uf = {FlagUf};
      bins nx = {FlagNx};
    }
    x_op_rm_flag: cross cp_op, cp_rm, cp_flag;
  endgroup

  covergroup cg_flag_add with function sample (int op, int rm, int flag);
    cp_op: coverpoint op {
      bins add = {RefAdd};
      bins sub = {RefSub};
    }
    cp_rm: coverpoint rm {bins rm[] = {[0 : 4]};}
    cp_flag: coverpoint flag {
      bins nv = {FlagNv};
      bins of = {FlagOf};
      bins nx = {FlagNx};
    }
    x_op_rm_flag: cross cp_op, cp_rm, cp_flag;
  endgroup

  covergroup cg_flag_dz with function sample (int rm);
    cp_rm: coverpoint rm {bins rm[] = {[0 : 4]};}
  endgroup

  covergroup cg_flag_sqrt with function sample (int rm, int flag);
    cp_rm: coverpoint rm {bins rm[] = {[0 : 4]};}
    cp_flag: coverpoint flag {
      bins nv = {FlagNv};
      bins nx = {FlagNx};
    }
    x_rm_flag: cross cp_rm, cp_flag;
  endgroup

  covergroup cg_flag_to_int with function sample (int op, int rm, int flag);
    cp_op: coverpoint op {
      bins w = {RefCvtWS};
      bins wu = {RefCvtWuS};
    }
    cp_rm: coverpoint rm {bins rm[] = {[0 : 4]};}
    cp_flag: coverpoint flag {
      bins nv = {FlagNv};
      bins nx = {FlagNx};
    }
    x_op_rm_flag: cross cp_op, cp_rm, cp_flag;
  endgroup

  covergroup cg_flag_to_fp with function sample (int op, int rm);
    cp_op: coverpoint op {
      bins w = {RefCvtSW};
      bins wu = {RefCvtSWu};
    }
    cp_rm: coverpoint rm {bins rm[] = {[0 : 4]};}
    x_op_rm: cross cp_op, cp_rm;
  endgroup

  covergroup cg_flag_cmp with function sample (int op);
    cp_op: coverpoint op {
      bins min = {RefMin};
      bins max = {RefMax};
      bins eq = {RefEq};
      bins lt = {RefLt};
      bins le = {RefLe};
    }
  endgroup

  covergroup cg_class_a with function sample (int op, int cls);
    cp_op: coverpoint op {bins op[] = {[0 : RefCvtWuS]};}  // every operation with a float a
    cp_class: coverpoint cls {bins cls[] = {[0 : 9]};}
    x_op_class: cross cp_op, cp_class;
  endgroup

  covergroup cg_class_b with function sample (int op, int cls);
    cp_op: coverpoint op {
      bins add = {RefAdd};
      bins sub = {RefSub};
      bins mul = {RefMul};
      bins madd = {RefMadd};
      bins msub = {RefMsub};
      bins nmsub = {RefNmsub};
      bins nmadd = {RefNmadd};
      bins div = {RefDiv};
      bins sgnj = {RefSgnj};
      bins sgnjn = {RefSgnjn};
      bins sgnjx = {RefSgnjx};
      bins min = {RefMin};
      bins max = {RefMax};
      bins eq = {RefEq};
      bins lt = {RefLt};
      bins le = {RefLe};
    }
    cp_class: coverpoint cls {bins cls[] = {[0 : 9]};}
    x_op_class: cross cp_op, cp_class;
  endgroup

  covergroup cg_class_c with function sample (int op, int cls);
    cp_op: coverpoint op {bins op[] = {[RefMadd : RefNmadd]};}
    cp_class: coverpoint cls {bins cls[] = {[0 : 9]};}
    x_op_class: cross cp_op, cp_class;
  endgroup

  covergroup cg_class_res with function sample (int op, int cls);
    cp_op: coverpoint op {bins op[] = {[RefAdd : RefDiv]};}
    cp_class: coverpoint cls {bins cls[] = {[0 : 7], 9};}
    x_op_class: cross cp_op, cp_class;
  endgroup

  function new();
    cg_op_rm = new();
    cg_flag_fma = new();
    cg_flag_add = new();
    cg_flag_dz = new();
    cg_flag_sqrt = new();
    cg_flag_to_int = new();
    cg_flag_to_fp = new();
    cg_flag_cmp = new();
    cg_class_a = new();
    cg_class_b = new();
    cg_class_c = new();
    cg_class_res = new();
  endfunction

  // The fclass.s class index (bit position of the fclass mask) of x.
  static function int class_of(logic [31:0] x);
    bit s = x[31];
    if (x[30:23] == 8'hff) begin
      if (x[22:0] == 0) return s ? 0 : 7;
      return x[22] ? 9 : 8;
    end
    if (x[30:0] == 0) return s ? 3 : 4;
    if (x[30:23] == 0) return s ? 2 : 5;
    return s ? 1 : 6;
  endfunction

  function void sample(fpu_ref_op_e op, int rm, logic [31:0] a, logic [31:0] b, logic [31:0] c,
                       logic [31:0] value, logic [4:0] flags);
    int o = int'(op);
    cg_op_rm.sample(o, rm);
    for (int f = 0; f < 5; f++) begin
      if (!flags[f]) continue;
      if (op inside {RefMul, RefMadd, RefMsub, RefNmsub, RefNmadd, RefDiv}) begin
        cg_flag_fma.sample(o, rm, f);
      end
      if (op inside {RefAdd, RefSub}) cg_flag_add.sample(o, rm, f);
      if (op == RefDiv && f == FlagDz) cg_flag_dz.sample(rm);
      if (op == RefSqrt) cg_flag_sqrt.sample(rm, f);
      if (op inside {RefCvtWS, RefCvtWuS}) cg_flag_to_int.sample(o, rm, f);
      if (op inside {RefCvtSW, RefCvtSWu} && f == FlagNx) cg_flag_to_fp.sample(o, rm);
      if (op inside {RefMin, RefMax, RefEq, RefLt, RefLe} && f == FlagNv) cg_flag_cmp.sample(o);
    end
    if (op <= RefCvtWuS) cg_class_a.sample(o, class_of(a));
    cg_class_b.sample(o, class_of(b));
    if (op inside {[RefMadd : RefNmadd]}) cg_class_c.sample(o, class_of(c));
    if (op <= RefDiv) cg_class_res.sample(o, class_of(value));
  endfunction
endclass
