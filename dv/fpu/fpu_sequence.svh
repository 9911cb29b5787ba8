// fpu_sequence: a source of FPU requests. next() fills the operation, rounding mode and
// operands of the next request (the driver assigns the tag) and returns 0 when the sequence
// is done. The base class holds a prepared list; subclasses fill it or override next().
class fpu_sequence;
  dl_fpu_req_t items[$];
  int unsigned pos = 0;

  virtual function bit next(ref dl_fpu_req_t r);
    if (pos >= items.size()) return 0;
    r = items[pos++];
    return 1;
  endfunction

  virtual function int unsigned remaining();
    return items.size() - pos;
  endfunction

  // A request with every operand random (the ones the operation does not name stay random).
  static function dl_fpu_req_t blank(dl_fpu_op_e op, int rm);
    dl_fpu_req_t r;
    r.op = op;
    r.rm = 3'(rm);
    r.a = $urandom();
    r.b = $urandom();
    r.c = $urandom();
    r.tag = '0;
    return r;
  endfunction
endclass
