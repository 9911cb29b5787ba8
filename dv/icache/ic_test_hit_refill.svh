// ic_test_hit_refill: L1 hits to other lines while refills arrive and are written (instruction-
// cache document, Pipeline, hit read, and Refill, sharing of the data RAMs and of the response
// path). Each round invalidates the caches and warms a line H into the L1 through slot 0; then
// every MSHR is given a refill (Mshrs / 2 slots each miss a cold line of their own, at a
// random block, with their next-line prefetches) with a fixed memory latency, and the last
// slot, which waits for no refill, fetches H (an L0 miss that hits in the L1) a number of cycles
// later that steps through the rounds, so that the hit falls before the ARs, on the R beats
// and on the data-RAM writes of the refills. Expected (Ordering and bandwidth, L1 hit): the
// hit's critical beat on the slot's L1 response port three cycles after its L1 request
// handshake, plus at most one cycle for a refill write to the same way (the slot waits for no
// refill); measured from the handshake, so that the arbitration among the slots' requests and
// a lookup stage held by a miss (Limitations, head-of-line) are not counted; every answer
// against the memory image. The rounds in which refill beats arrived while the hit was in the
// L1 are counted, and at least a quarter of the rounds must be such rounds.
class ic_test_hit_refill extends ic_test;
  localparam int unsigned Latency = 24;
  int unsigned rounds;
  int unsigned under_refill;
  int unsigned late;
  longint      lat_min = 64'h7FFF_FFFF;
  longint      lat_max;
  longint      core_max;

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
    // a demand and its next-line prefetch per miss slot: every MSHR busy, no miss waiting for
    // one (a waiting miss could hold the lookup stage, Limitations)
    misses   = (env.cfg.mshrs / 2 < hit_slot - 1) ? env.cfg.mshrs / 2 : hit_slot - 1;
    if (misses == 0) misses = 1;
    rounds   = Latency + 16;
    env.fetch[hit_slot].keep_log = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      logic [31:0] hot;
      logic [31:0] a[$];
      longint      lat;
      longint      core_lat;
      longint      t_req;
      longint      t_rsp;
      longint      n;
      logic [dl_icache_pkg::L0TagBits-1:0] tag;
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
      t_req  = -1;
      t_rsp  = -1;
      n      = 0;
      // n counts the edges seen here (the s_* copies are those of the edge before each
      // falling edge)
      while ((env.fetch[hit_slot].log.size() == 0) || (t_rsp < 0)) begin
        env.wait_cycles(1);
        n++;
        // the hit slot's demand for H taken by the L1, and the first beat of its answer
        if ((t_req < 0) && ic_vifs::fetch[hit_slot].s_l1_req_valid &&
            ic_vifs::fetch[hit_slot].s_l1_req_ready &&
            !ic_vifs::fetch[hit_slot].s_l1_req.prefetch &&
            (ic_vifs::fetch[hit_slot].s_l1_req.addr[31:5] == hot[31:5])) begin
          t_req = n;
          tag   = ic_vifs::fetch[hit_slot].s_l1_req.tag;
        end
        if ((t_req >= 0) && (t_rsp < 0) && ic_vifs::fetch[hit_slot].s_l1_rsp_valid &&
            (ic_vifs::fetch[hit_slot].s_l1_rsp.tag == tag)) begin
          t_rsp = n;
        end
        // a refill beat on the port while the hit waits in the L1
        if ((t_req >= 0) && (t_rsp < 0)) during |= (ic_vifs::axi.s_r_valid === 1'b1);
      end
      wait_quiet(env);
      lat     = t_rsp - t_req;
      lat_min = (lat < lat_min) ? lat : lat_min;
      lat_max = (lat > lat_max) ? lat : lat_max;
      under_refill += during;
      if (lat > 4) late++;
      core_lat = env.fetch[hit_slot].log[0].answered - env.fetch[hit_slot].log[0].accepted;
      core_max = (core_lat > core_max) ? core_lat : core_max;
      env.rpt.check((lat >= 3) && (lat <= 4),
                    $sformatf({"round %0d: L1 hit of slot %0d: first beat %0d cycles after the ",
                               "L1 handshake (refill beats arriving: %0d); the specification ",
                               "gives 3, at most one more for a refill write to the same way"},
                              r, hit_slot, lat, during));
    end
  endtask

  virtual function void check(ic_env env);
    $display("%s", $sformatf({"hit_refill: %0d rounds, %0d with refill beats arriving during ",
                              "the hit; L1 handshake to first beat %0d..%0d cycles (%0d rounds ",
                              "over 4); fetch handshake to answer at most %0d"}, rounds,
                             under_refill, lat_min, lat_max, late, core_max));
    env.rpt.check(under_refill * 4 >= rounds,
                  $sformatf("only %0d of %0d hits met refill beats", under_refill, rounds));
  endfunction
endclass
