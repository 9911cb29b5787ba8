// ic_test_cwf_merge: fetches of several slots to one line at different blocks, merged into one
// MSHR, critical beat first (instruction-cache document, Refill: critical beat, hit to the line
// being refilled; Ordering and bandwidth: L1 miss). Each round every slot fetches a random
// block of one cold line, in the same cycle or up to two cycles apart, with a memory latency of
// 30 cycles, so that every request joins before the first R beat. Expected: one refill of the
// line; its critical beat is that of the request the L1 took first (the allocating one); each
// slot's fetch answered one cycle after the R beat that holds its block, the k-th beat of the
// refill with k = (its beat - c) mod LineBeats; every answer against the memory image; on the
// L0/L1 port every request gets the beats in the refill's order (port monitor).
class ic_test_cwf_merge extends ic_test;
  int unsigned rounds = 12;
  int unsigned checked;
  int unsigned joined_late_beat;   // answers of joined slots whose beat was not the first
  logic [31:0] first_addr;
  longint      first_cycle;
  int          first_slot;
  logic [31:0] watch_line;

  virtual function void configure(ic_env env);
    directed(env);
    env.cfg.ready_pct      = 100;
    env.cfg.gap_pct        = 0;
    env.cfg.lat_min        = 30;
    env.cfg.lat_max        = 30;
    env.cfg.reorder        = 1'b0;
    env.cfg.interleave_pct = 0;
  endfunction

  // The first L1 handshake of a demand for watch_line (slot, block address, cycle).
  task record(ic_env env);
    forever begin
      @(negedge env.ctrl.clk_i);
      if (first_slot >= 0) continue;
      for (int unsigned s = 0; s < env.cfg.num_cores; s++) begin
        if (ic_vifs::fetch[s].s_l1_req_valid && ic_vifs::fetch[s].s_l1_req_ready &&
            !ic_vifs::fetch[s].s_l1_req.prefetch &&
            ({ic_vifs::fetch[s].s_l1_req.addr[31:5], 5'd0} == watch_line)) begin
          first_slot  = int'(s);
          first_addr  = ic_vifs::fetch[s].s_l1_req.addr;
          first_cycle = env.cycle;
        end
      end
    end
  endtask

  virtual task run(ic_env env);
    first_slot = 0;
    fork
      record(env);
    join_none
    foreach (env.fetch[s]) env.fetch[s].keep_log = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      logic [31:0] line;
      logic [31:0] addr[];
      int unsigned from;
      int unsigned c;
      bit          found;
      ic_refill_checker::refill_t rf;
      line = env.cfg.code_base + 32'hA_0000 + 32'(r * 'h1040);
      addr = new[env.cfg.num_cores];
      invalidate(env);
      foreach (env.fetch[s]) env.fetch[s].log.delete();
      from       = env.refill.done.size();
      watch_line = line;
      first_slot = -1;
      foreach (addr[s]) begin
        addr[s] = line + 32'(8 * $urandom_range(3));
        if ((r % 2 == 1) && (s > 0)) env.wait_cycles($urandom_range(2));
        env.fetch[s].script.push_back(addr[s]);
      end
      wait_quiet(env);
      rf = env.refill.last_refill(env.ref_model.axi_addr(line), found);
      env.rpt.check(found && (env.refill.count_refills(env.ref_model.axi_addr(line), from) == 1),
                    $sformatf("round %0d: %0d refills of line %h fetched by %0d slots at once", r,
                              env.refill.count_refills(env.ref_model.axi_addr(line), from), line,
                              env.cfg.num_cores));
      env.rpt.check(first_slot >= 0, $sformatf("round %0d: no L1 request for line %h", r, line));
      if (!found || (first_slot < 0)) continue;
      c = beat_of(env, first_addr);
      env.rpt.check(rf.crit == c,
                    $sformatf({"round %0d: the L1 took slot %0d's request for %h first (beat ",
                               "%0d), the refill starts at beat %0d"}, r, first_slot,
                              first_addr, c, rf.crit));
      foreach (addr[s]) begin
        int unsigned k;
        env.rpt.check(env.fetch[s].log.size() == 1,
                      $sformatf("round %0d: slot %0d: %0d answers", r, s,
                                env.fetch[s].log.size()));
        if (env.fetch[s].log.size() != 1) continue;
        k = (beat_of(env, addr[s]) + env.cfg.line_beats - rf.crit) % env.cfg.line_beats;
        env.rpt.check(env.fetch[s].log[0].answered == rf.r_cycle[k] + 1,
                      $sformatf({"round %0d: slot %0d's fetch of %h (beat %0d) answered at ",
                                 "cycle %0d; the refill from beat %0d brought that beat at %0d ",
                                 "(its R beats at %p): the specification gives one cycle ",
                                 "after it"}, r, s, addr[s], beat_of(env, addr[s]),
                                env.fetch[s].log[0].answered, rf.crit, rf.r_cycle[k],
                                rf.r_cycle));
        if ((k > 0) && (s != first_slot)) joined_late_beat++;
        checked++;
      end
    end
  endtask

  virtual function void check(ic_env env);
    $display("%s", $sformatf({"cwf_merge: %0d rounds, %0d answers checked, %0d of joined ",
                              "slots on a later beat of the refill"}, rounds, checked,
                             joined_late_beat));
    env.rpt.check(checked == rounds * env.cfg.num_cores, "answers missing");
    env.rpt.check(joined_late_beat > 0, "no joined slot waited for a later beat");
  endfunction
endclass
