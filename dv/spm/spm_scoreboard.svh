// spm_scoreboard: compares the scratchpad with the reference model every cycle. The model gets
// the cycle's inputs (requests, cancels, reservation clears, arbiter configuration) and steps;
// the DUT's grants must equal the model's, bit for bit (the document's arbiter is exact), and in
// the next cycle every response (valid, err = 0, rdata or SC result) must equal the model's.
// Data of cancelled accesses and of words with unknown contents are not compared. It also
// counts what was exercised.
class spm_scoreboard;
  spm_cfg       cfg;
  spm_ref_model model;
  dl_tb_report  rpt;
  bit           exp_valid[MaxPorts];
  logic [31:0]  exp_data[MaxPorts];
  bit           exp_checked[MaxPorts];
  dl_pkg::dl_spm_req_t exp_req[MaxPorts];
  // statistics
  longint       grant_checks;
  longint       data_checks;
  longint       kind_count[string];
  longint       sc_success;
  longint       sc_failure;
  longint       cancelled;
  longint       resv_clears;
  int           trace_bank;   // +trace_bank=<b>: print bank b's requests and model state
  int           trace_word;   // +trace_word=<w>: print every grant to word w
  // The scratchpad registers the class weights (interconnect document, Per-bank arbiter): the
  // arbiters of a cycle use the weights of the cycle before, 0 in the first cycle after reset.
  logic [dl_pkg::MaxClasses-1:0][7:0] weight_seen;

  function new(spm_cfg cfg, spm_ref_model model, dl_tb_report rpt);
    this.cfg   = cfg;
    this.model = model;
    this.rpt   = rpt;
    clear_expected();
    grant_checks = 0;
    data_checks  = 0;
    sc_success   = 0;
    sc_failure   = 0;
    cancelled    = 0;
    resv_clears  = 0;
    if (!$value$plusargs("trace_bank=%d", trace_bank)) trace_bank = -1;
    if (!$value$plusargs("trace_word=%d", trace_word)) trace_word = -1;
    weight_seen = '0;
  endfunction

  function void clear_expected();
    foreach (exp_valid[p]) begin
      exp_valid[p]   = 1'b0;
      exp_checked[p] = 1'b0;
    end
  endfunction

  static function string kind_name(dl_pkg::dl_spm_req_t r);
    if (r.req.amo == dl_pkg::AmoNone) begin
      if (!r.req.we) return "load";
      return (r.req.be == 4'hF) ? "store" : "sub-word store";
    end
    return r.req.amo.name();
  endfunction

  function string describe(const ref spm_cycle_t rec, int unsigned p);
    return $sformatf("%s addr %h be %h wdata %h class %0d bank %0d%s", kind_name(rec.req[p]),
                     rec.req[p].req.addr, rec.req[p].req.be, rec.req[p].req.wdata,
                     rec.req[p].qos_class, cfg.bank_of_addr(rec.req[p].req.addr),
                     rec.cancel[p] ? " cancelled" : "");
  endfunction

  function void check(const ref spm_cycle_t rec);
    logic [MaxPorts-1:0] model_gnt;
    if (rec.in_reset) begin
      weight_seen = '0;
      model.reset();
      clear_expected();
      rpt.check((rec.rsp_valid & cfg.port_mask()) == '0,
                $sformatf("cycle %0d: rsp_valid %b in reset", rec.cycle, rec.rsp_valid));
      return;
    end
    check_responses(rec);
    // the model's cycle: weights as dl_spm's registered copy holds them (last cycle's inputs);
    // the limit and threshold of this cycle, which the model's level-2-due and aged flags
    // register at the edge (they act one cycle later)
    model.configure(weight_seen, rec.urgent_limit, rec.aging_threshold);
    weight_seen = rec.class_weight;
    model.resv_clear(rec.resv_clear & cfg.core_mask());
    for (int unsigned p = 0; p < cfg.num_ports; p++) begin
      model.request(p, rec.req_valid[p], rec.req[p], rec.cancel[p]);
    end
    model.step();
    if (trace_bank >= 0) trace(rec);
    model_gnt = '0;
    for (int unsigned p = 0; p < cfg.num_ports; p++) model_gnt[p] = model.granted(p);
    grant_checks++;
    if ((rec.gnt & cfg.port_mask()) !== model_gnt) begin
      string detail;
      detail = "";
      for (int unsigned p = 0; p < cfg.num_ports; p++) begin
        if (rec.gnt[p] !== model_gnt[p]) begin
          detail = {detail, $sformatf("; port %0d gnt %b, model %b (%s)", p, rec.gnt[p],
                                      model_gnt[p], describe(rec, p))};
        end
      end
      rpt.error($sformatf("cycle %0d: grants %b, model %b%s", rec.cycle,
                          rec.gnt & cfg.port_mask(), model_gnt, detail));
    end else begin
      rpt.check(1'b1, "");
    end
    for (int unsigned p = 0; p < cfg.num_ports; p++) begin
      exp_valid[p] = model.response(p, exp_data[p], exp_checked[p]);
      exp_req[p]   = rec.req[p];
      if (exp_valid[p] && (cfg.word_of_addr(rec.req[p].req.addr) == trace_word)) begin
        logic [31:0] now;
        bit          known;
        known = model.word(trace_word, now);
        $display("trace cycle %0d word %0d: port %0d %s, response %h%s, model word %h%s",
                 rec.cycle, trace_word, p, describe(rec, p), exp_data[p],
                 exp_checked[p] ? "" : " (not compared)", now, known ? "" : " (unknown)");
      end
      if (exp_valid[p]) begin
        kind_count[kind_name(rec.req[p])]++;
        if (rec.cancel[p]) cancelled++;
        if (!rec.cancel[p] && rec.req[p].req.amo == dl_pkg::AmoSc) begin
          if (exp_data[p] == 0) sc_success++;
          else sc_failure++;
        end
      end
    end
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      if (rec.resv_clear[c]) resv_clears++;
    end
  endfunction

  function void trace(const ref spm_cycle_t rec);
    string line;
    line = "";
    for (int unsigned p = 0; p < cfg.num_ports; p++) begin
      if (rec.req_valid[p] && (cfg.bank_of_addr(rec.req[p].req.addr) == trace_bank)) begin
        line = {line, $sformatf(" p%0d:c%0d%s%s%s", p,
                                cfg.effective_class(rec.req[p].qos_class),
                                spm_protocol_checker::is_rmw(rec.req[p]) ? "rmw" : "",
                                rec.gnt[p] ? "+G" : "", model.granted(p) ? "+M" : "")};
      end
    end
    $display("trace cycle %0d bank %0d:%s | wait %0d,%0d,%0d | %s", rec.cycle, trace_bank, line,
             model.wait_count(0), model.wait_count(1), model.wait_count(2),
             model.describe_bank(trace_bank));
  endfunction

  // Responses of the previous cycle's grants.
  function void check_responses(const ref spm_cycle_t rec);
    for (int unsigned p = 0; p < cfg.num_ports; p++) begin
      if (rec.rsp_valid[p] !== exp_valid[p]) begin
        rpt.error($sformatf("cycle %0d port %0d: rsp_valid %b, expected %b", rec.cycle, p,
                            rec.rsp_valid[p], exp_valid[p]));
        continue;
      end
      if (!exp_valid[p]) continue;
      rpt.check(rec.rsp[p].err === 1'b0,
                $sformatf("cycle %0d port %0d: err %b on a scratchpad access", rec.cycle, p,
                          rec.rsp[p].err));
      if (exp_checked[p]) begin
        data_checks++;
        rpt.check(rec.rsp[p].rdata === exp_data[p],
                  $sformatf("cycle %0d port %0d: rdata %h, model %h (%s addr %h granted in %0d)",
                            rec.cycle, p, rec.rsp[p].rdata, exp_data[p], kind_name(exp_req[p]),
                            exp_req[p].req.addr, rec.cycle - 1));
      end
    end
  endfunction

  function void summary();
    string kinds;
    kinds = "";
    foreach (kind_count[k]) kinds = {kinds, $sformatf(" %s %0d,", k, kind_count[k])};
    $display("scoreboard: %0d cycles of grants compared, %0d response data compared",
             grant_checks, data_checks);
    $display("scoreboard: granted:%s cancelled %0d, SC success %0d failure %0d, resv_clear %0d",
             kinds, cancelled, sc_success, sc_failure, resv_clears);
  endfunction
endclass
