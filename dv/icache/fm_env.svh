// fm_env: builds the agents and models of one fabric-master test and runs the core-clock loop:
// after every falling edge of clk_core it takes the transfers of the last rising edge at every
// source and the register port, updates the regulator models with the grants (the AxQOS each
// grant must carry goes to the master-port monitor), keeps the class counters' model (grants,
// stall cycles, longest wait) and, without aging, checks that no grant goes to a lower AxQOS
// while a higher one waits; then drives the next edge. The master port is served by the memory
// agent in clk_fabric. A source waiting longer than the watchdog ends the test.
class fm_env;
  fm_cfg                              cfg;
  dl_axi_agent_pkg::dl_axi_mem_cfg    axi_cfg;
  dl_axi_agent_pkg::dl_axi_mem_agent  mem;
  fm_burst_master                     bursts[$];
  fm_word_master                      words[$];
  fm_regulator_model                  regs[$];
  fm_reg_master                       reg_port;
  fm_mst_monitor                      mst;
  dl_common_tb_pkg::dl_tb_report      rpt;
  virtual fm_reg_if                   rif;
  longint                             cycle;
  bit                                 checkers_idle;
  int unsigned                        reset_left;
  int unsigned                        reset_request;   // from the test: applied by step()
  int unsigned                        resets;
  int unsigned                        age_limit;
  int unsigned                        priority_checks;
  int                                 trace_src = -1;   // plusarg +trace_src=<n>

  // class counter model (since the last clear)
  bit                                 counting;
  bit                                 clear_with_aw;  // an AW request in the last clear's cycle
  int unsigned                        class_stalls[4];
  longint                             class_maxwait[4];
  int unsigned                        burst_grants[4];

  function new(int unsigned num_cores, int unsigned num_dma, int unsigned beat_bytes,
               int unsigned num_classes, int unsigned preset);
    cfg = new(num_cores, num_dma, beat_bytes, num_classes, preset);
    cfg.read_test();
    rpt       = new("fabric_mst");
    rif       = fm_vifs::regs;
    age_limit = 64;
    void'($value$plusargs("trace_src=%d", trace_src));
  endfunction

  function void build();
    dl_axi_agent_pkg::dl_axi_mem_image image;
    void'($urandom(cfg.seed));
    cfg.upper_bits         = {1'b1, 8'($urandom)};
    axi_cfg                = new("master_axi");
    axi_cfg.data_bytes     = cfg.beat_bytes;
    axi_cfg.id_bits        = 6;
    axi_cfg.set_backpressure(cfg.ready_pct, cfg.gap_pct);
    axi_cfg.set_latency(cfg.lat_min, cfg.lat_max);
    axi_cfg.reorder        = cfg.reorder;
    axi_cfg.interleave_pct = cfg.interleave_pct;
    axi_cfg.publish        = 1'b1;
    axi_cfg.max_reads      = 256;
    axi_cfg.max_writes     = 256;
    image                  = new(cfg.seed);
    mem                    = new(fm_vifs::mst, axi_cfg, image);
    mst                    = new(cfg, mem, rpt);
    for (int unsigned i = 0; i < cfg.num_src; i++) begin
      fm_regulator_model m;
      m = new(cfg.reset_qos_in(i));
      regs.push_back(m);
    end
    for (int unsigned b = 0; b < cfg.num_burst; b++) begin
      fm_burst_master bm;
      bm = new(fm_vifs::burst[b], cfg, b, mem, rpt);
      bursts.push_back(bm);
    end
    for (int unsigned k = 0; k < cfg.num_word; k++) begin
      fm_word_master wm;
      wm = new(fm_vifs::word[k], cfg, k, mem, rpt);
      words.push_back(wm);
    end
    reg_port   = new(rif, rpt);
    mst.bursts = bursts;
    mst.words  = words;
    mst.regs   = regs;
    if (cfg.errors) begin
      // a 256-byte slice of every source's window answers SLVERR, another DECERR
      for (int unsigned b = 0; b < cfg.num_burst; b++) begin
        logic [63:0] lo;
        lo = cfg.burst_base(b) + 64'h3100;
        void'(mem.add_error(lo, lo + 64'h100, 2'b10));
        lo = cfg.burst_base(b) + 64'h0080_0900;
        void'(mem.add_error(lo, lo + 64'h2000, 2'b11));
      end
      for (int unsigned k = 0; k < cfg.num_word; k++) begin
        logic [63:0] lo;
        lo = cfg.word_axi(cfg.word_base(k) + 32'h200);
        void'(mem.add_error(lo, lo + 64'h40, (k % 2 == 0) ? 2'b10 : 2'b11));
      end
    end
    $display("%s", cfg.sprint());
    $display("%s", axi_cfg.sprint());
  endfunction

  // Reset of both domains for `cycles` core cycles, applied by the cycle loop.
  function void request_reset(int unsigned cycles);
    reset_request = cycles;
  endfunction

  function void start_reset(int unsigned cycles);
    reset_left = cycles;
    rif.rst_n  = 1'b0;
    resets++;
    foreach (bursts[b]) begin
      bursts[b].reset();
    end
    foreach (words[k]) begin
      words[k].reset();
    end
    foreach (regs[i]) begin
      regs[i].reset(cfg.reset_qos_in(i));
    end
    reg_port.reset();
    age_limit = 64;
    counting  = 1'b0;
  endfunction

  // The models of one edge at the burst sources.
  function void burst_models(longint t);
    bit stalled[4];
    foreach (stalled[c]) begin
      stalled[c] = 1'b0;
    end
    for (int unsigned b = 0; b < cfg.num_burst; b++) begin
      fm_burst_master bm;
      bm = bursts[b];
      foreach (bm.grants[g]) begin
        fm_mst_monitor::qos_exp_t e;
        int unsigned              c;
        e.addr = bm.grants[g].addr;
        e.qos  = regs[b].qos(bm.grants[g].beats);
        c      = cfg.qos_class(e.qos);
        if (trace_src == int'(b)) begin
          $display("[%0d] source %0d %s grant %h, %0d beats, bucket %0d/%0d (rate %0d): AxQOS %0d",
                   t, b, bm.grants[g].is_write ? "AW" : "AR", e.addr, bm.grants[g].beats,
                   regs[b].tokens, regs[b].cap(), regs[b].rate, e.qos);
        end
        if (bm.grants[g].is_write) begin
          mst.exp_aw[b].push_back(e);
        end else begin
          mst.exp_ar[b].push_back(e);
        end
        if (counting) begin
          burst_grants[c]++;
          if (bm.grants[g].wait_cycles > class_maxwait[c]) begin
            class_maxwait[c] = bm.grants[g].wait_cycles;
          end
        end
      end
      if (bm.ar_waiting) begin
        stalled[cfg.qos_class(regs[b].qos(bm.ar_wait_beats))] = 1'b1;
      end
      if (bm.aw_waiting) begin
        stalled[cfg.qos_class(regs[b].qos(bm.aw_wait_beats))] = 1'b1;
      end
    end
    if (age_limit == 0) begin
      priority_check(1'b0);
      priority_check(1'b1);
    end
    for (int unsigned b = 0; b < cfg.num_burst; b++) begin
      int unsigned taken;
      taken = 0;
      foreach (bursts[b].grants[g]) begin
        taken += bursts[b].grants[g].beats;
      end
      regs[b].step(taken);
    end
    if (counting) begin
      foreach (stalled[c]) begin
        class_stalls[c] += stalled[c];
      end
    end
  endfunction

  // Without aging the highest AxQOS wins: no grant to a source while another waits with a
  // higher AxQOS (fabric-master document, Arbitration).
  function void priority_check(bit is_write);
    for (int unsigned g = 0; g < cfg.num_burst; g++) begin
      foreach (bursts[g].grants[n]) begin
        if (bursts[g].grants[n].is_write == is_write) begin
          logic [3:0] qg;
          qg = regs[g].qos(bursts[g].grants[n].beats);
          for (int unsigned w = 0; w < cfg.num_burst; w++) begin
            bit         waiting;
            logic [3:0] qw;
            waiting = is_write ? bursts[w].aw_waiting : bursts[w].ar_waiting;
            qw      = regs[w].qos(is_write ? bursts[w].aw_wait_beats : bursts[w].ar_wait_beats);
            if (waiting) begin
              priority_checks++;
              rpt.check(qw <= qg, $sformatf({"%s granted to source %0d (AxQOS %0d) while source ",
                                             "%0d waits with AxQOS %0d, aging off"},
                                            is_write ? "AW" : "AR", g, qg, w, qw));
            end
          end
        end
      end
    end
  endfunction

  function void step();
    longint t;
    t = cycle;
    if (rif.s_rst_n) begin
      foreach (bursts[b]) begin
        bursts[b].observe(t);
      end
      burst_models(t);
      foreach (words[k]) begin
        words[k].observe(t);
      end
      reg_port.observe(t);
      // A clear written in cycle t: the counters hold the events of cycles t + 1 and later
      // (fabric-master document, Registers); the grant count at the master port is the test's.
      if (reg_port.clear_accepted) begin
        clear_source_counts();
        clear_with_aw = 1'b0;
        foreach (bursts[b]) begin
          clear_with_aw |= bursts[b].aw_requested;
        end
      end
      mst.process(counting);
    end
    if (reset_request > 0) begin
      start_reset(reset_request);
      reset_request = 0;
    end
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rif.rst_n = 1'b1;
        mst.reset();
      end
    end else begin
      foreach (bursts[b]) begin
        bursts[b].drive(t);
      end
      foreach (words[k]) begin
        words[k].drive();
      end
      reg_port.drive();
    end
    foreach (bursts[b]) begin
      if (!bursts[b].idle() && (t - bursts[b].last_progress > cfg.watchdog) &&
          (reset_left == 0)) begin
        dl_common_tb_pkg::dl_tb_report::timeout(
          $sformatf("burst source %0d: no progress since cycle %0d (cycle %0d)", b,
                    bursts[b].last_progress, t));
      end
    end
    foreach (words[k]) begin
      if (words[k].busy && (t - words[k].last_progress > cfg.watchdog)) begin
        dl_common_tb_pkg::dl_tb_report::timeout(
          $sformatf("word source %0d: access granted in cycle %0d unanswered at cycle %0d",
                    words[k].src, words[k].open.granted, t));
      end
    end
    cycle++;
  endfunction

  task main_loop();
    forever begin
      @(negedge rif.clk_i);
      step();
    end
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(negedge rif.clk_i);
  endtask

  // Register access through the register port, waiting for the response.
  task reg_access(bit we, logic [11:0] offset, logic [31:0] wdata, logic [3:0] be,
                  output logic [31:0] rdata, output bit err);
    fm_reg_master::op_t op;
    int unsigned        n;
    op.we     = we;
    op.offset = offset;
    op.wdata  = wdata;
    op.be     = be;
    n         = reg_port.accesses;
    reg_port.ops.push_back(op);
    while (reg_port.accesses == n) begin
      wait_cycles(1);
    end
    rdata = reg_port.results[$].rdata;
    err   = reg_port.results[$].err;
  endtask

  task reg_write(logic [11:0] offset, logic [31:0] wdata, logic [3:0] be = 4'hF);
    logic [31:0] rdata;
    bit          err;
    reg_access(1'b1, offset, wdata, be, rdata, err);
    rpt.check(!err, $sformatf("register write %h answered err", offset));
  endtask

  task reg_read(logic [11:0] offset, output logic [31:0] rdata);
    bit err;
    reg_access(1'b0, offset, 32'd0, 4'hF, rdata, err);
    rpt.check(!err, $sformatf("register read %h answered err", offset));
  endtask

  // Writes the regulator settings of source i from its model.
  task program_regulator(int unsigned i);
    reg_write(12'h100 + 12'(16 * i), regs[i].ctrl_word());
    reg_write(12'h104 + 12'(16 * i), 32'(regs[i].rate));
    reg_write(12'h108 + 12'(16 * i), 32'(regs[i].bucket));
  endtask

  task set_age_limit(int unsigned limit);
    reg_write(12'h008, 32'(limit));
    age_limit = limit;
  endtask

  function void clear_source_counts();
    foreach (class_stalls[c]) begin
      class_stalls[c]  = 0;
      class_maxwait[c] = 0;
      burst_grants[c]  = 0;
    end
  endfunction

  // Clears the class counters and the model at a quiet time.
  task clear_counters();
    reg_write(12'h004, 32'd1);
    foreach (class_stalls[c]) begin
      class_stalls[c]  = 0;
      class_maxwait[c] = 0;
      burst_grants[c]  = 0;
    end
    mst.clear_counts();
    counting = 1'b1;
  endtask

  function void sources_enable(bit bursts_on, bit words_on);
    foreach (bursts[b]) begin
      bursts[b].enabled = bursts_on;
    end
    foreach (words[k]) begin
      words[k].enabled = words_on;
    end
  endfunction

  function bit quiet();
    bit q;
    q = checkers_idle && (mem.drv.outstanding() == 0) && reg_port.idle() && (reset_left == 0) &&
        (mem.mon.aw_pending.size() == 0);
    foreach (bursts[b]) begin
      q &= bursts[b].idle();
    end
    foreach (words[k]) begin
      q &= words[k].idle();
    end
    return q;
  endfunction

  task drain(int unsigned limit = 20000);
    int unsigned waited;
    sources_enable(1'b0, 1'b0);
    waited = 0;
    while (!quiet() && (waited < limit)) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(4);
    rpt.check(quiet(), $sformatf("not drained after %0d cycles", limit));
  endtask

  task run_test();
    fm_test test;
    case (cfg.test)
      "random":   test = fm_test_random::new();
      "regs":     test = fm_test_regs::new();
      "arb":      test = fm_test_arb::new();
      "counters": test = fm_test_counters::new();
      "counters_clear": test = fm_test_counters_clear::new();
      "stream":   test = fm_test_stream::new();
      default: begin
        rpt.error($sformatf("unknown test %s", cfg.test));
        dl_common_tb_pkg::dl_tb_report::finish_all();
      end
    endcase
    test.configure(this);
    cfg.read_knobs();
    build();
    rif.rst_n      = 1'b0;
    rif.upper_bits = cfg.upper_bits;
    foreach (bursts[b]) begin
      bursts[b].reset();
      bursts[b].enabled = 1'b0;
    end
    foreach (words[k]) begin
      words[k].reset();
      words[k].enabled = 1'b0;
    end
    reg_port.reset();
    fork
      mem.run();
      main_loop();
    join_none
    reset_left = 6;
    wait_cycles(12);
    test.run(this);
    drain();
    foreach (bursts[b]) begin
      bursts[b].check_memory();
    end
    report();
    test.check(this);
    rpt.summary();
    mem.rpt.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  endtask

  function void report();
    foreach (bursts[b]) begin
      $display("%s", $sformatf({"%s: burst source %0d: %0d reads (%0d beats), %0d writes, ",
                                "%0d error responses, longest wait %0d"},
               cfg.test, b, bursts[b].reads, bursts[b].r_beats, bursts[b].writes,
               bursts[b].err_rsps, bursts[b].max_wait));
    end
    foreach (words[k]) begin
      $display("%s: word source %0d: %0d loads, %0d stores, %0d AMOs, %0d err", cfg.test,
               words[k].src, words[k].loads, words[k].stores, words[k].amos, words[k].errs);
    end
    $display("%s", $sformatf({"%s: master port %0d ARs, %0d AWs; %0d priority checks; ",
                              "%0d resets; %0d register accesses"},
             cfg.test, mst.ars, mst.aws, priority_checks, resets, reg_port.accesses));
    $display("%s", mem.stats());
  endfunction
endclass
