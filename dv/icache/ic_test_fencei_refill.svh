// ic_test_fencei_refill: fence.i during a refill that starts at a later beat (instruction-cache
// document, Invalidate of the L1; Refill). Each round slot 0 fetches a block of a beat c > 0 of
// a cold line L (a refill of two bursts, memory latency 30 cycles); d cycles later, d stepping
// through the rounds from before the first AR to after the last write, the memory image of L
// changes and slot 1 executes fence.i in the next cycle. In odd rounds slot 2 fetches L one to
// three cycles after the fence.i (while the dead refill may still be in flight), in even rounds
// after everything is quiet; then slot 0 fetches L again. Expected: slot 0's first fetch is
// answered (old or new data: it was accepted before the invalidate; so may its second, from
// its own L0, which slot 1's fence.i does not invalidate); slot 2's fetch, accepted after the
// fence.i, returns the new data (the reference model: no older content after the first
// invalidate that reached the L1 and the slot's L0), so the dead refill neither allocates the
// line nor takes the later miss, which costs a refill of its own (two refills of L in a round
// whose fence.i came after the first refill's AR).
class ic_test_fencei_refill extends ic_test;
  int unsigned rounds = 40;
  int unsigned after_ar;   // rounds whose fence.i came after the refill's first AR

  virtual function void configure(ic_env env);
    directed(env);
    env.cfg.ready_pct      = 100;
    env.cfg.gap_pct        = 0;
    env.cfg.lat_min        = 30;
    env.cfg.lat_max        = 30;
    env.cfg.reorder        = 1'b0;
    env.cfg.interleave_pct = 0;
  endfunction

  virtual task run(ic_env env);
    foreach (env.fetch[s]) env.fetch[s].keep_log = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      logic [31:0] line;
      logic [31:0] a0;
      logic [31:0] a2;
      int unsigned c;
      int unsigned from;
      ic_env::inval_t iv;
      line = env.cfg.code_base + 32'hE_0000 + 32'(r * 'h1060);
      c    = $urandom_range(env.cfg.line_beats - 1, 1);
      a0   = line + 32'(c * env.cfg.beat_bytes);
      a2   = line + 32'(8 * $urandom_range(3));
      invalidate(env);
      foreach (env.fetch[s]) env.fetch[s].log.delete();
      from = env.refill.done.size();
      env.fetch[0].script.push_back(a0);
      env.wait_cycles(r);
      env.ref_model.change_line(line);
      iv.due  = env.cycle + 1;
      iv.slot = 1;
      env.scheduled.push_back(iv);
      if (r % 2 == 1) begin
        env.wait_cycles($urandom_range(3, 1) + 1);
        env.fetch[2].script.push_back(a2);
      end
      wait_quiet(env);
      if (r % 2 == 0) begin
        logic [31:0] a[$];
        a.push_back(a2);
        fetch_and_wait(env, 2, a);
      end
      begin
        logic [31:0] a[$];
        a.push_back(a0);
        fetch_and_wait(env, 0, a);
      end
      env.rpt.check((env.fetch[0].log.size() == 2) && (env.fetch[2].log.size() == 1),
                    $sformatf("round %0d: %0d and %0d answers to slots 0 and 2, expected 2 and 1",
                              r, env.fetch[0].log.size(), env.fetch[2].log.size()));
      // when slot 0's refill had sent its first AR before the fence.i (so its MSHR was
      // allocated before the invalidate), slot 2's miss after the fence.i took a refill of its
      // own, which brought the new data (the data of its L1 beats checked against the
      // reference model by the port monitor)
      begin
        longint first_ar;
        first_ar = -1;
        for (int unsigned i = from; i < env.refill.done.size(); i++) begin
          if ((env.refill.done[i].line == env.ref_model.axi_addr(line)) &&
              ((first_ar < 0) || (env.refill.done[i].ar_cycle[0] < first_ar))) begin
            first_ar = env.refill.done[i].ar_cycle[0];
          end
        end
        if ((first_ar >= 0) && (first_ar < iv.due)) begin
          after_ar++;
          env.rpt.check(env.refill.count_refills(env.ref_model.axi_addr(line), from) >= 2,
                        $sformatf({"round %0d: %0d refills of line %h, fence.i at cycle %0d ",
                                   "after the refill's AR at %0d: slot 2's later miss took ",
                                   "none of its own"}, r,
                                  env.refill.count_refills(env.ref_model.axi_addr(line), from),
                                  line, iv.due, first_ar));
        end
      end
    end
  endtask

  virtual function void check(ic_env env);
    $display("%s", $sformatf({"fencei_refill: %0d rounds, %0d with the fence.i after the ",
                              "refill's first AR, %0d fence.i in all"}, rounds, after_ar,
                             env.flushes));
    env.rpt.check(after_ar * 2 >= rounds, $sformatf("only %0d of %0d fence.i after the AR",
                                                    after_ar, rounds));
    env.rpt.check(env.flushes >= rounds, "fence.i missing");
  endfunction
endclass
