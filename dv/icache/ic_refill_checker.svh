// ic_refill_checker: the L1's refill rules on its fabric burst-source port (instruction-cache
// document, Refill): each MSHR reads its line critical beat first with one or two INCR bursts
// on its ID (ID = MSHR index): the first at the line address plus c beats with len
// LineBeats - 1 - c, then, only when c > 0, the second at the line address with len c - 1; no
// other read on the ID until the refill's LineBeats beats have arrived; upper address bits,
// size of the beat, cache 4'b0010, prot 3'b100, QoS 0; AW and W never valid; R and B always
// ready. It keeps a record of every refill (ID, line, critical beat, AR cycles, the cycle of
// each R beat in arrival order) for the directed tests, and counts the refills of each line.
class ic_refill_checker;
  typedef struct {
    int unsigned id;
    logic [63:0] line;       // AXI address of the line
    int unsigned crit;       // critical beat c: the first burst's first beat
    longint      ar_cycle[$];
    int unsigned ar_len[$];
    longint      r_cycle[$];  // every R beat, in arrival order (beat (c + k) mod LineBeats)
    bit          r_err[$];
    bit          second_due;  // c > 0 and the second burst not yet seen
  } refill_t;

  virtual dl_axi_if   vif;
  ic_cfg              cfg;
  dl_common_tb_pkg::dl_tb_report rpt;
  refill_t            open_id[int unsigned];
  refill_t            done[$];     // completed refills, oldest first
  int unsigned        ars;
  int unsigned        refills;
  int unsigned        split_refills;  // refills of two bursts (c > 0)
  int unsigned        max_open;
  bit                 trace;   // plusarg +trace_axi: print every AR and last R beat

  function new(virtual dl_axi_if vif, ic_cfg cfg, dl_common_tb_pkg::dl_tb_report rpt);
    this.vif = vif;
    this.cfg = cfg;
    this.rpt = rpt;
    trace    = $test$plusargs("trace_axi");
  endfunction

  function void reset();
    open_id.delete();
  endfunction

  // The last completed refill of a line (AXI address of the line); found 0 when there is none.
  function refill_t last_refill(logic [63:0] line, output bit found);
    refill_t none;
    found = 1'b0;
    for (int i = int'(done.size()) - 1; i >= 0; i--) begin
      if (done[i].line == line) begin
        found = 1'b1;
        return done[i];
      end
    end
    return none;
  endfunction

  // Refills of a line completed since record index from.
  function int unsigned count_refills(logic [63:0] line, int unsigned from = 0);
    int unsigned n;
    n = 0;
    for (int unsigned i = from; i < done.size(); i++) n += (done[i].line == line);
    return n;
  endfunction

  function void observe(longint t);
    if (!vif.s_rst_n) begin
      return;
    end
    rpt.check(!vif.s_aw_valid && !vif.s_w_valid, "refill port: AW or W valid");
    rpt.check(vif.s_r_ready && vif.s_b_ready, "refill port: R or B not ready");
    if (trace && vif.s_ar_valid && vif.s_ar_ready) begin
      $display("[%0d] refill AR id %0d addr %h len %0d", t, vif.s_ar_id, vif.s_ar_addr,
               vif.s_ar_len);
    end
    if (trace && vif.s_r_valid && vif.s_r_ready && vif.s_r_last) begin
      $display("[%0d] refill R last id %0d", t, vif.s_r_id);
    end
    if (vif.s_r_valid && vif.s_r_ready) begin
      int unsigned id;
      id = int'(vif.s_r_id);
      if (!open_id.exists(id)) begin
        rpt.error($sformatf("refill port: R beat on ID %0d without a refill", id));
      end else begin
        open_id[id].r_cycle.push_back(t);
        open_id[id].r_err.push_back(vif.s_r_resp[1]);
        if (open_id[id].r_cycle.size() == cfg.line_beats) begin
          rpt.check(!open_id[id].second_due,
                    $sformatf("refill of line %h: every beat arrived before its second AR",
                              open_id[id].line));
          done.push_back(open_id[id]);
          open_id.delete(id);
        end
      end
    end
    if (vif.s_ar_valid && vif.s_ar_ready) begin
      int unsigned id;
      string       what;
      int unsigned beat_off;
      id   = int'(vif.s_ar_id);
      what = $sformatf({"refill AR id %0d addr %h len %0d size %0d burst %0d cache %b prot %b ",
                        "qos %0d"},
                       id, vif.s_ar_addr, vif.s_ar_len, vif.s_ar_size, vif.s_ar_burst,
                       vif.s_ar_cache, vif.s_ar_prot, vif.s_ar_qos);
      rpt.check(id < cfg.mshrs, {what, ": ID is not an MSHR index"});
      rpt.check(vif.s_ar_addr[39:31] == cfg.upper_bits, {what, ": upper address bits"});
      rpt.check((vif.s_ar_addr[63:40] == '0) &&
                (int'(vif.s_ar_addr[4:0]) % int'(cfg.beat_bytes) == 0),
                {what, ": not a beat address"});
      rpt.check((1 << vif.s_ar_size) == cfg.beat_bytes, {what, ": size"});
      rpt.check(vif.s_ar_burst == 2'b01, {what, ": burst not INCR"});
      rpt.check(vif.s_ar_cache == 4'b0010, {what, ": cache"});
      rpt.check(vif.s_ar_prot == 3'b100, {what, ": prot"});
      rpt.check(vif.s_ar_qos == 4'd0, {what, ": qos"});
      beat_off = int'(vif.s_ar_addr[4:0]) / int'(cfg.beat_bytes);
      if (!open_id.exists(id)) begin
        // the first burst: from the critical beat to the line's last beat
        refill_t f;
        f.id         = id;
        f.line       = {vif.s_ar_addr[63:5], 5'd0};
        f.crit       = beat_off;
        f.second_due = (beat_off > 0);
        f.ar_cycle.push_back(t);
        f.ar_len.push_back(int'(vif.s_ar_len));
        rpt.check(int'(vif.s_ar_len) == cfg.line_beats - 1 - int'(beat_off),
                  $sformatf("%s: first burst of the line from beat %0d, len must be %0d", what,
                            beat_off, cfg.line_beats - 1 - int'(beat_off)));
        open_id[id] = f;
        refills++;
        split_refills += (beat_off > 0);
      end else begin
        // the second burst: the line's beats before the critical one
        rpt.check(open_id[id].second_due,
                  {what, ": a read on an ID whose refill has had its bursts"});
        rpt.check((vif.s_ar_addr[63:5] == open_id[id].line[63:5]) && (beat_off == 0) &&
                  (int'(vif.s_ar_len) == int'(open_id[id].crit) - 1),
                  $sformatf({"%s: the second burst of line %h (critical beat %0d) is len %0d ",
                             "at the line address"}, what, open_id[id].line, open_id[id].crit,
                            open_id[id].crit - 1));
        open_id[id].second_due = 1'b0;
        open_id[id].ar_cycle.push_back(t);
        open_id[id].ar_len.push_back(int'(vif.s_ar_len));
      end
      ars++;
      if (open_id.size() > max_open) begin
        max_open = open_id.size();
      end
    end
  endfunction
endclass
