// ic_test_hit_refill: L1 hits to other lines while refills arrive and are written (instruction-
// cache document, Pipeline, hit read, and Refill, sharing of the data RAMs and of the response
// path). Each round invalidates the caches and warms a line H into the L1 through slot 0; then
// every MSHR is given a refill (the middle slots each miss a cold line of their own, at a
// random block, with their next-line prefetches) with a fixed memory latency, and the last
// slot, which waits for no refill, fetches H (an L0 miss that hits in the L1) a number of cycles
// later that steps through the rounds, so that the hit falls before the ARs, on the R beats
// and on the data-RAM writes of the refills. Expected: the hit answered to the core with the
// L1 hit latency, five cycles from the fetch handshake (Ordering and bandwidth: L0 miss that
// hits in the L1), plus at most one cycle for a refill write to the same way; every answer
// against the memory image. The rounds in which the hit's lookup found refill beats arriving
// are counted, and at least a quarter of the rounds must be such rounds.
class ic_test_hit_refill extends ic_test;
  localparam int unsigned Latency = 24;
  int unsigned rounds;
  int unsigned under_refill;
  int unsigned late;
  longint      lat_min = 64'h7FFF_FFFF;
  longint      lat_max;

  virtual function void configure(ic_env env);
    directed(env);
    env.cfg.ready_pct      = 100;
    env.cfg.gap_pct        = 0;
    env.cfg.lat_min        = Latency;
    env.cfg.lat_max        = Latency;
    env.cfg.reorder        = 1'b0;
    env.cfg.interleave_pct = 0;
  endfunction

  virtual task run(ic_env env);
    int unsigned hit_slot;
    int unsigned misses;
    hit_slot = env.cfg.num_cores - 1;
    misses   = (env.cfg.mshrs < hit_slot - 1) ? env.cfg.mshrs : hit_slot - 1;
    rounds   = Latency + 16;
    env.fetch[hit_slot].keep_log = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      logic [31:0] hot;
      logic [31:0] a[$];
      longint      lat;
      bit          during;
      hot = env.cfg.code_base + 32'h6_0000 + 32'(r * 256) + 32'(8 * $urandom_range(3));
      invalidate(env);
      a.push_back(hot);
      fetch_and_wait(env, 0, a);
      env.fetch[hit_slot].log.delete();
      // refills: one cold line per middle slot, each in a 64 KiB block of its own and in a set
      // other than H's and the other misses' (and their prefetches'), so that no refill evicts H
      for (int unsigned s = 1; s <= misses; s++) begin
        env.fetch[s].script.push_back(env.cfg.code_base + 32'h10_0000 + 32'(s * 'h1_0000) +
                                      32'h800 + 32'(s * 256) + 32'(r * 256) +
                                      32'(8 * $urandom_range(3)));
      end
      env.wait_cycles(r);
      env.fetch[hit_slot].script.push_back(hot);
      during = 1'b0;
      while (env.fetch[hit_slot].log.size() == 0) begin
        env.wait_cycles(1);
        // a refill beat on the port while the hit waits (the R channel of the memory)
        during |= (ic_vifs::axi.s_r_valid === 1'b1);
      end
      wait_quiet(env);
      lat     = env.fetch[hit_slot].log[0].answered - env.fetch[hit_slot].log[0].accepted;
      lat_min = (lat < lat_min) ? lat : lat_min;
      lat_max = (lat > lat_max) ? lat : lat_max;
      under_refill += during;
      if (lat > 6) late++;
      env.rpt.check((lat >= 5) && (lat <= 6),
                    $sformatf({"round %0d: L1 hit of slot %0d answered %0d cycles after its ",
                               "handshake (refill beats arriving: %0d); the specification ",
                               "gives 5, at most one more for a refill write to the same way"},
                              r, hit_slot, lat, during));
    end
  endtask

  virtual function void check(ic_env env);
    $display("%s", $sformatf({"hit_refill: %0d rounds, %0d with refill beats arriving during the ",
                              "hit; hit latency %0d..%0d cycles (%0d rounds over 6)"}, rounds,
                             under_refill, lat_min, lat_max, late));
    env.rpt.check(under_refill * 4 >= rounds,
                  $sformatf("only %0d of %0d hits met refill beats", under_refill, rounds));
  endfunction
endclass
