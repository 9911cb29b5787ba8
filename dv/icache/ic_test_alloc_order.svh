// ic_test_alloc_order: the order in which L1 misses take MSHRs while every MSHR is busy
// (instruction-cache document, Pipeline, allocation order). Each round invalidates the caches
// and, with a long fixed memory latency, lets the first Mshrs/2 slots fetch a cold line each
// (a demand and its next-line prefetch: every MSHR busy), then every other slot fetch a cold
// line of its own, in the same cycle or a few cycles apart. Their demands park and fill the
// park buffer, the next ones and the prefetches wait in the lookup stage and the L0s. The L1
// handshakes (line, kind, cycle) and the refills' last R beats go into the reference model,
// whose allocation order (demands oldest first, then prefetches oldest first) is compared with
// the order of the refills' first ARs (a refill is one or two bursts, Refill). Every line is
// in a set of its own, so no way is reserved by another line.
class ic_test_alloc_order extends ic_test;
  int unsigned rounds = 8;
  int unsigned checked_rounds;
  int unsigned demands_first;   // rounds in which a demand took an MSHR ahead of an older prefetch
  ic_ref_model::l1_req_t reqs[$];
  longint      rlast[$];
  logic [63:0] ars[$];
  bit          recording;

  virtual function void configure(ic_env env);
    directed(env);
    env.cfg.ready_pct      = 100;
    env.cfg.gap_pct        = 0;
    env.cfg.lat_min        = 120;
    env.cfg.lat_max        = 120;
    env.cfg.reorder        = 1'b0;
    env.cfg.interleave_pct = 0;
  endfunction

  // The L1 handshakes of every slot, at each edge (the refills come from the refill checker).
  task record(ic_env env);
    forever begin
      @(negedge env.ctrl.clk_i);
      if (!recording) continue;
      for (int unsigned s = 0; s < env.cfg.num_cores; s++) begin
        if (ic_vifs::fetch[s].s_l1_req_valid && ic_vifs::fetch[s].s_l1_req_ready) begin
          ic_ref_model::l1_req_t r;
          r.line     = {ic_vifs::fetch[s].s_l1_req.addr[31:5], 5'd0};
          r.prefetch = ic_vifs::fetch[s].s_l1_req.prefetch;
          r.accepted = env.cycle;
          reqs.push_back(r);
        end
      end
    end
  endtask

  virtual task run(ic_env env);
    int unsigned busy_slots;
    busy_slots = env.cfg.mshrs / 2;
    fork
      record(env);
    join_none
    for (int unsigned r = 0; r < rounds; r++) begin
      logic [31:0] base;
      logic [31:0] order[$];
      bit          ok;
      bit          prefetch_seen;
      int unsigned from;
      base = env.cfg.code_base + 32'h2_0000 + 32'(r * 'h1000);
      invalidate(env);
      from = env.refill.done.size();
      reqs.delete();
      rlast.delete();
      ars.delete();
      recording = 1'b1;
      // every MSHR busy: a demand and its prefetch per slot, lines four apart
      for (int unsigned s = 0; s < busy_slots; s++) begin
        env.fetch[s].script.push_back(base + 32'(128 * s) + 32'(8 * $urandom_range(3)));
      end
      env.wait_cycles(12);
      // the waiting slots: together (even rounds) or up to three cycles apart
      for (int unsigned s = busy_slots; s < env.cfg.num_cores; s++) begin
        if ((r % 2 == 1) && (s > busy_slots)) begin
          env.wait_cycles($urandom_range(3, 1));
        end
        env.fetch[s].script.push_back(base + 32'(128 * s) + 32'(8 * $urandom_range(3)));
      end
      wait_quiet(env, 8000);
      recording = 1'b0;
      // each refill's line in the order of its first AR, and the cycles of the refills' last
      // beats in time order (one or two bursts per refill, Refill)
      begin
        ic_refill_checker::refill_t rf[$];
        for (int unsigned i = from; i < env.refill.done.size(); i++) begin
          int unsigned k;
          k = rf.size();
          while ((k > 0) && (rf[k-1].ar_cycle[0] > env.refill.done[i].ar_cycle[0])) k--;
          rf.insert(k, env.refill.done[i]);
        end
        foreach (rf[i]) ars.push_back(rf[i].line);
        foreach (rf[i]) rlast.push_back(rf[i].r_cycle[env.cfg.line_beats-1]);
        rlast.sort();
      end
      env.ref_model.alloc_order(reqs, rlast, order);
      ok = (order.size() == ars.size());
      foreach (order[i]) begin
        if (i < ars.size()) begin
          ok &= (env.ref_model.axi_addr(order[i]) == ars[i]);
        end
      end
      if (!ok) begin
        foreach (reqs[i]) begin
          $display("round %0d: L1 request %0d: line %h %s at cycle %0d", r, i, reqs[i].line,
                   reqs[i].prefetch ? "prefetch" : "demand", reqs[i].accepted);
        end
        foreach (ars[i]) begin
          $display("round %0d: refill AR %0d: %h, expected %h", r, i, ars[i],
                   (i < order.size()) ? env.ref_model.axi_addr(order[i]) : 64'd0);
        end
      end
      env.rpt.check(ok, $sformatf({"round %0d: %0d refill ARs in an order other than the ",
                                   "allocation order of %0d lines (listed above)"},
                                  r, ars.size(), order.size()));
      env.rpt.check(reqs.size() == 2 * env.cfg.num_cores,
                    $sformatf({"round %0d: %0d L1 requests, expected a demand and a prefetch per ",
                               "slot"},
                              r, reqs.size()));
      // the order is exercised: some demand was taken by the L1 after some prefetch and
      // allocated before it
      prefetch_seen = 1'b0;
      foreach (reqs[i]) begin
        if (reqs[i].prefetch && (i >= 2 * busy_slots)) begin
          prefetch_seen = 1'b1;
        end else if (prefetch_seen && !reqs[i].prefetch) begin
          demands_first++;
          break;
        end
      end
      checked_rounds++;
    end
  endtask

  virtual function void check(ic_env env);
    $display("%s", $sformatf({"alloc_order: %0d rounds of %0d waiting slots behind %0d busy ",
                              "MSHRs checked against the model; %0d rounds with a demand taken ",
                              "after a prefetch"},
                             checked_rounds, env.cfg.num_cores - env.cfg.mshrs / 2,
                             env.cfg.mshrs, demands_first));
    env.rpt.check(checked_rounds == rounds, "rounds missing");
  endfunction
endclass
