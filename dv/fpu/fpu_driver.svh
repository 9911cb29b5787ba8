// fpu_driver: drives the request port and flush_i. It takes the next request of its sequence
// (after an idle cycle with probability gap_pct), gives it the next tag and offers it until it
// is accepted, unchanged; a flush drops an offered request, as the core's flush kills the
// instruction. While nothing is offered, req_i carries random contents (req_ready_o depends on
// req_i.op, never on req_valid_i). flush_i is raised in a cycle with probability
// flush_permille / 1000.
class fpu_driver;
  virtual fpu_if vif;
  fpu_cfg        cfg;
  fpu_sequence   seq;
  dl_fpu_req_t   cur;
  bit            holding = 0;
  bit            exhausted = 0;
  logic [7:0]    next_tag = '0;
  int unsigned   offered = 0;
  int unsigned   dropped = 0;
  int unsigned   flushes = 0;

  function new(virtual fpu_if vif, fpu_cfg cfg, fpu_sequence seq);
    this.vif = vif;
    this.cfg = cfg;
    this.seq = seq;
  endfunction

  // The inputs of one cycle (called after the falling edge).
  function void drive();
    if (!holding && !exhausted && ($urandom_range(0, 99) >= cfg.gap_pct)) begin
      if (seq.next(cur)) begin
        cur.tag = next_tag;
        next_tag++;
        holding = 1;
        offered++;
      end else begin
        exhausted = 1;
      end
    end
    vif.req_valid = holding;
    if (holding) begin
      vif.req = cur;
    end else begin
      vif.req = fpu_sequence::blank(fpu_op_of(fpu_ref_op_e'($urandom_range(0, RefNumOps - 1))),
                                    $urandom_range(0, 4));
      vif.req.tag = 8'($urandom());
    end
    vif.flush = (cfg.flush_permille != 0) && ($urandom_range(0, 999) < cfg.flush_permille);
    if (vif.flush) flushes++;
  endfunction

  // What the rising edge did with the offered request.
  function void update(bit accepted, bit flushed);
    if (accepted) begin
      holding = 0;
    end else if (flushed && holding) begin
      holding = 0;
      dropped++;
    end
  endfunction

  function void reset();
    if (holding) dropped++;
    holding = 0;
    vif.req_valid = 0;
    vif.flush = 0;
  endfunction

  function bit done();
    return exhausted && !holding;
  endfunction
endclass
