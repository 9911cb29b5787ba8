// ic_test_cwf: a miss in the middle of a line, critical beat first (instruction-cache document,
// Refill: critical beat, bursts; Ordering and bandwidth: L1 miss). Slot 0 fetches one block of
// a cold line, each block of the line in turn over the rounds, with a fixed memory latency.
// Expected, checked on the refill port by the refill checker and here: the refill's first
// burst starts at the beat that holds the block (critical beat c = the fetch's beat), INCR to
// the line's last beat, then, only when c > 0, a second INCR burst from the line address for
// the beats before c, on the same ID; the fetch answered one cycle after the refill's first R
// beat, whichever beat holds the block; so the miss latency is the same for every block.
// Every answer against the memory image. Run at memory latencies of 1 and 20 cycles.
class ic_test_cwf extends ic_test;
  int unsigned rounds_per_latency = 16;
  int unsigned checked;
  int unsigned split;
  longint      lat_min[2];
  longint      lat_max[2];

  virtual function void configure(ic_env env);
    directed(env);
    env.cfg.ready_pct      = 100;
    env.cfg.gap_pct        = 0;
    env.cfg.lat_min        = 1;
    env.cfg.lat_max        = 1;
    env.cfg.reorder        = 1'b0;
    env.cfg.interleave_pct = 0;
  endfunction

  virtual task run(ic_env env);
    int unsigned lats[2];
    lats[0] = 1;
    lats[1] = 20;
    env.fetch[0].keep_log = 1'b1;
    foreach (lats[l]) begin
      env.axi_cfg.set_latency(lats[l], lats[l]);
      lat_min[l] = 64'h7FFF_FFFF;
      lat_max[l] = 0;
      for (int unsigned r = 0; r < rounds_per_latency; r++) begin
        logic [31:0] line;
        logic [31:0] a[$];
        int unsigned c;
        bit          found;
        longint      lat;
        ic_refill_checker::refill_t rf;
        line = env.cfg.code_base + 32'h8_0000 + 32'(l * 'h1_0000) + 32'(r * 'h440);
        a.push_back(line + 32'(8 * (r % 4)));
        c = beat_of(env, a[0]);
        invalidate(env);
        env.fetch[0].log.delete();
        fetch_and_wait(env, 0, a);
        rf  = env.refill.last_refill(env.ref_model.axi_addr(line), found);
        env.rpt.check(found && (env.fetch[0].log.size() == 1),
                      $sformatf("latency %0d round %0d: no refill of line %h or no answer",
                                lats[l], r, line));
        if (!found || (env.fetch[0].log.size() != 1)) continue;
        lat = env.fetch[0].log[0].answered - env.fetch[0].log[0].accepted;
        lat_min[l] = (lat < lat_min[l]) ? lat : lat_min[l];
        lat_max[l] = (lat > lat_max[l]) ? lat : lat_max[l];
        env.rpt.check(rf.crit == c,
                      $sformatf({"latency %0d round %0d: fetch of %h (beat %0d): the refill's ",
                                 "first burst starts at beat %0d"}, lats[l], r, a[0], c,
                                rf.crit));
        env.rpt.check(rf.ar_cycle.size() == ((c > 0) ? 2 : 1),
                      $sformatf("latency %0d round %0d: %0d bursts for a refill from beat %0d",
                                lats[l], r, rf.ar_cycle.size(), c));
        env.rpt.check(env.fetch[0].log[0].answered == rf.r_cycle[0] + 1,
                      $sformatf({"latency %0d round %0d: fetch of %h (beat %0d) answered at ",
                                 "cycle %0d, the refill's first R beat at %0d: the ",
                                 "specification gives one cycle after it"}, lats[l], r, a[0],
                                c, env.fetch[0].log[0].answered, rf.r_cycle[0]));
        split += (rf.ar_cycle.size() == 2);
        checked++;
      end
      $display("%s", $sformatf({"cwf: memory latency %0d: L1 miss latency %0d..%0d core ",
                                "cycles over every block of the line"}, lats[l], lat_min[l],
                               lat_max[l]));
      env.rpt.check(lat_min[l] == lat_max[l],
                    $sformatf({"memory latency %0d: L1 miss latency %0d..%0d, the ",
                               "specification gives the same for every block"}, lats[l],
                              lat_min[l], lat_max[l]));
    end
  endtask

  virtual function void check(ic_env env);
    $display("cwf: %0d misses checked, %0d refills of two bursts", checked, split);
    env.rpt.check(checked == 2 * rounds_per_latency, "rounds missing");
  endfunction
endclass
