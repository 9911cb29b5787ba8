// fpu_seq_directed: the directed special values crossed over operations and rounding modes.
// Operations that round get every mode; the others (sign injection, min/max, compares,
// classify) a random mode per vector. Binary operations cross every special a with every
// special b; the fused forms add fused_c_count addends per (a, b), taken in turn from the
// specials; the conversions from integers use the integer specials. Then halfway cases (ties)
// in every mode. The list is shuffled, so that divides and square roots meet pipelined
// operations at the result port.
class fpu_seq_directed extends fpu_sequence;
  function new(fpu_stim stim, int unsigned fused_c_count, int unsigned halfway_per_mode);
    int unsigned c_index = 0;
    dl_fpu_op_e op;
    op = op.first();
    do begin
      fpu_ref_op_e code = fpu_ref_op(op);
      bit rounds = code inside {[RefAdd : RefSqrt], [RefCvtWS : RefCvtSWu]};
      int rm_last = rounds ? 4 : 0;
      for (int rm = 0; rm <= rm_last; rm++) begin
        if (code inside {RefCvtSW, RefCvtSWu}) begin
          foreach (fpu_stim::int_specials[i]) begin
            dl_fpu_req_t r = blank(op, rm);
            r.a = fpu_stim::int_specials[i];
            items.push_back(r);
          end
        end else if (code inside {RefSqrt, RefClass, RefCvtWS, RefCvtWuS}) begin
          foreach (fpu_stim::specials[i]) begin
            dl_fpu_req_t r = blank(op, rounds ? rm : $urandom_range(0, 4));
            r.a = fpu_stim::specials[i];
            items.push_back(r);
          end
        end else begin
          foreach (fpu_stim::specials[i]) begin
            foreach (fpu_stim::specials[j]) begin
              int n = (code inside {[RefMadd : RefNmadd]}) ? fused_c_count : 1;
              for (int k = 0; k < n; k++) begin
                dl_fpu_req_t r = blank(op, rounds ? rm : $urandom_range(0, 4));
                r.a = fpu_stim::specials[i];
                r.b = fpu_stim::specials[j];
                r.c = fpu_stim::specials[c_index];
                c_index = (c_index + 1) % fpu_stim::specials.size();
                items.push_back(r);
              end
            end
          end
        end
      end
      op = op.next();
    end while (op != op.first());
    for (int rm = 0; rm <= 4; rm++) begin
      for (int unsigned i = 0; i < halfway_per_mode; i++) begin
        dl_fpu_req_t r = blank(FpuAdd, rm);
        stim.halfway_req(r);
        items.push_back(r);
      end
    end
    items.shuffle();
  endfunction
endclass
