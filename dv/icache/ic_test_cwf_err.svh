// ic_test_cwf_err: an R error during a refill that starts at a later beat (instruction-cache
// document, Refill; Hit, miss and refill of the L0; Errors). Each round takes a cold line E and
// makes one of its beats (the critical beat, a beat of the second burst, or another beat of the
// first where the line has one after c) or the whole line answer SLVERR or DECERR for the next
// burst that touches it. Slot 0
// fetches a block of a beat c > 0 (a refill of two bursts) and then every other block of E, and
// one cycle later slot 1 another block of E (it joins the MSHR). Expected: the
// refill from beat c; err on exactly the blocks of the erroneous beat, for both slots, the data
// of the others; the line not allocated: slot 2's fetch of an erroneous block afterwards costs
// a new refill and returns the data without err. Every answer against the memory image.
class ic_test_cwf_err extends ic_test;
  int unsigned rounds = 16;
  int unsigned err_seen;
  int unsigned kinds[4];

  virtual function void configure(ic_env env);
    directed(env);
    env.cfg.ready_pct = 90;
    env.cfg.gap_pct   = 10;
    env.cfg.lat_min   = 10;
    env.cfg.lat_max   = 20;
  endfunction

  virtual task run(ic_env env);
    foreach (env.fetch[s]) env.fetch[s].keep_log = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      logic [31:0] line;
      logic [31:0] a0;
      logic [31:0] a1;
      logic [31:0] re[$];
      logic [63:0] lo;
      logic [1:0]  resp;
      int unsigned c;
      int          ebeat;   // -1: the whole line
      int unsigned kind;
      int unsigned from;
      bit          found;
      ic_refill_checker::refill_t rf;
      line = env.cfg.code_base + 32'hC_0000 + 32'(r * 'h2020);
      // a block of a beat c > 0
      c    = $urandom_range(env.cfg.line_beats - 1, 1);
      a0   = line + 32'(c * env.cfg.beat_bytes) +
             32'(8 * $urandom_range(env.cfg.beat_bytes / 8 - 1));
      a1   = line + 32'(8 * $urandom_range(3));
      kind = r % 4;
      case (kind)
        0: ebeat = int'(c);                                    // the critical beat
        1: ebeat = int'($urandom_range(c - 1));                // the second burst
        2: ebeat = (c == env.cfg.line_beats - 1) ? 0 :         // another beat of the first
                   int'($urandom_range(env.cfg.line_beats - 1, c + 1));
        default: ebeat = -1;                                   // every beat
      endcase
      kinds[kind]++;
      resp = (r % 2 == 0) ? 2'b10 : 2'b11;
      lo   = env.ref_model.axi_addr(line);
      if (ebeat < 0) begin
        // two one-time regions, one per burst of the refill (one burst touching both uses
        // both)
        void'(env.mem.add_error(lo + 64'(c * env.cfg.beat_bytes), lo + 64'd32, resp, 1, 1'b1,
                                1'b0));
        void'(env.mem.add_error(lo, lo + 64'(c * env.cfg.beat_bytes), resp, 1, 1'b1, 1'b0));
      end else begin
        lo = lo + 64'(ebeat * int'(env.cfg.beat_bytes));
        void'(env.mem.add_error(lo, lo + 64'(env.cfg.beat_bytes), resp, 1, 1'b1, 1'b0));
      end
      invalidate(env);
      foreach (env.fetch[s]) env.fetch[s].log.delete();
      from = env.refill.done.size();
      // slot 0's blocks in one script, so that its line buffer serves the later ones
      env.fetch[0].script.push_back(a0);
      for (int unsigned b = 0; b < 4; b++) begin
        if (line + 32'(8 * b) != a0) env.fetch[0].script.push_back(line + 32'(8 * b));
      end
      env.wait_cycles(1);
      env.fetch[1].script.push_back(a1);
      wait_quiet(env);
      rf = env.refill.last_refill(env.ref_model.axi_addr(line), found);
      env.rpt.check(found && (rf.crit == c),
                    $sformatf("round %0d: fetch of %h (beat %0d): the refill starts at beat %0d",
                              r, a0, c, found ? rf.crit : -1));
      foreach (env.fetch[s]) begin
        if (s > 1) continue;
        foreach (env.fetch[s].log[i]) begin
          bit want;
          want = (ebeat < 0) || (beat_of(env, env.fetch[s].log[i].addr) == ebeat);
          env.rpt.check(env.fetch[s].log[i].err == want,
                        $sformatf("round %0d: slot %0d block %h err %0d, expected %0d (%s)", r,
                                  s, env.fetch[s].log[i].addr, env.fetch[s].log[i].err, want,
                                  (ebeat < 0) ? "error on every beat" :
                                  $sformatf("error on beat %0d, refill from beat %0d", ebeat,
                                            c)));
          err_seen += env.fetch[s].log[i].err;
        end
      end
      env.rpt.check(env.fetch[0].log.size() == 4 && env.fetch[1].log.size() == 1,
                    $sformatf("round %0d: %0d and %0d answers for 4 and 1 fetches", r,
                              env.fetch[0].log.size(), env.fetch[1].log.size()));
      // not allocated: slot 2 refetches an erroneous block from memory and gets the data
      re.push_back((ebeat < 0) ? a0 : line + 32'(ebeat * int'(env.cfg.beat_bytes)));
      fetch_and_wait(env, 2, re);
      env.rpt.check((env.fetch[2].log.size() == 1) && !env.fetch[2].log[0].err,
                    $sformatf("round %0d: slot 2's refetch of %h after the error: err %0d", r,
                              re[0], (env.fetch[2].log.size() > 0) ? env.fetch[2].log[0].err :
                              1));
      env.rpt.check(env.refill.count_refills(env.ref_model.axi_addr(line), from) == 2,
                    $sformatf({"round %0d: %0d refills of line %h: the erroneous one must not ",
                               "allocate, so slot 2 refetches"}, r,
                              env.refill.count_refills(env.ref_model.axi_addr(line), from),
                              line));
    end
  endtask

  virtual function void check(ic_env env);
    $display("%s", $sformatf({"cwf_err: %0d rounds (error on the critical beat %0d, the second ",
                              "burst %0d, a later beat %0d, every beat %0d), %0d blocks with err"},
                             rounds, kinds[0], kinds[1], kinds[2], kinds[3], err_seen));
    env.rpt.check(err_seen >= rounds, "too few errors delivered");
  endfunction
endclass
