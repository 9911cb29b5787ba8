// ic_env: builds the agents, monitors and reference model of one instruction-cache test and runs
// the cycle loop: after every falling edge it takes the transfers of the last rising edge
// (fetch responses, L0/L1 beats, refill ARs, invalidates), then drives the next edge: random
// events (fence.i, cluster invalidate, image changes followed by an invalidate, one-time
// errors, reset under traffic) and every slot's fetch stream. A fetch waiting longer than the
// watchdog ends the test. The test object chooses the knobs and the directed sequence.
class ic_env;
  typedef struct {
    longint due;
    int     slot;    // -1: cluster invalidate
  } inval_t;

  ic_cfg                              cfg;
  dl_axi_agent_pkg::dl_axi_mem_cfg    axi_cfg;
  dl_axi_agent_pkg::dl_axi_mem_agent  mem;
  ic_ref_model                        ref_model;
  ic_fetch_agent                      fetch[$];
  ic_l1_port_monitor                  port[$];
  ic_refill_checker                   refill;
  dl_common_tb_pkg::dl_tb_report      rpt;         // test flow and coverage
  dl_common_tb_pkg::dl_tb_report      fetch_rpt;   // fetch ports against the reference model
  dl_common_tb_pkg::dl_tb_report      port_rpt;    // L0/L1 protocol and L1 beat data
  dl_common_tb_pkg::dl_tb_report      refill_rpt;  // refill rules on the fabric port
  virtual ic_ctrl_if                  ctrl;
  longint                             cycle;
  bit                                 axi_idle;

  // event control
  bit                                 random_events;
  inval_t                             scheduled[$];
  int unsigned                        reset_left;
  int unsigned                        reset_request;   // from the test: applied by step()
  bit                                 inval_now;
  int                                 flush_now;
  // statistics
  int unsigned                        flushes;
  int unsigned                        invals;
  int unsigned                        resets;
  int unsigned                        changes;
  int unsigned                        shot_errs;
  int unsigned                        l1_lookups;
  int unsigned                        l1_hits;
  int unsigned                        l1_misses;
  int unsigned                        l1_merges;

  function new(int unsigned num_cores, int unsigned line_beats, int unsigned beat_bytes,
               int unsigned mshrs, int unsigned l0_bytes, int unsigned l1_bytes,
               int unsigned preset);
    cfg = new(num_cores, line_beats, beat_bytes, mshrs, l0_bytes, l1_bytes, preset);
    cfg.read_test();
    rpt        = new("icache");
    fetch_rpt  = new("icache_fetch");
    port_rpt   = new("icache_l0_l1");
    refill_rpt = new("icache_refill");
    ctrl      = ic_vifs::ctrl;
    flush_now = -1;
  endfunction

  function void build();
    void'($urandom(cfg.seed));
    cfg.upper_bits         = 9'($urandom);
    axi_cfg                = new("refill_axi");
    axi_cfg.data_bytes     = cfg.beat_bytes;
    axi_cfg.id_bits        = dl_pkg::FabSrcIdBits;
    axi_cfg.set_backpressure(cfg.ready_pct, cfg.gap_pct);
    axi_cfg.set_latency(cfg.lat_min, cfg.lat_max);
    axi_cfg.reorder        = cfg.reorder;
    axi_cfg.interleave_pct = cfg.interleave_pct;
    begin
      dl_axi_agent_pkg::dl_axi_mem_image image;
      image = new(cfg.seed);
      mem   = new(ic_vifs::axi, axi_cfg, image);
    end
    ref_model = new(cfg, mem);
    refill    = new(ic_vifs::axi, cfg, refill_rpt);
    for (int unsigned s = 0; s < cfg.num_cores; s++) begin
      ic_fetch_agent     f;
      ic_l1_port_monitor p;
      f = new(ic_vifs::fetch[s], cfg, ref_model, fetch_rpt, s);
      p = new(ic_vifs::fetch[s], cfg, ref_model, mem, port_rpt, s);
      fetch.push_back(f);
      port.push_back(p);
    end
    // permanent error lines: the line of the second hot target of slots 0, 1, ...; one beat of
    // one line, the whole of the next
    for (int unsigned i = 0; i < cfg.perm_err_lines; i++) begin
      logic [31:0] line;
      logic [63:0] lo;
      ic_fetch_agent f;
      f    = fetch[i % cfg.num_cores];
      line = {f.hot[1 % f.hot.size()][31:5], 5'd0};
      lo   = ref_model.axi_addr(line);
      if (i % 2 == 0) begin
        lo = lo + 64'(cfg.beat_bytes * (cfg.line_beats - 1));
        void'(mem.add_error(lo, lo + 64'(cfg.beat_bytes), 2'b10, -1, 1'b1, 1'b0));
      end else begin
        void'(mem.add_error(lo, lo + 64'd32, 2'b11, -1, 1'b1, 1'b0));
      end
    end
    random_events = 1'b1;
    $display("%s", cfg.sprint());
    $display("%s", axi_cfg.sprint());
  endfunction

  function bit chance_ppm(int unsigned ppm);
    return (ppm > 0) && ($urandom_range(999_999) < ppm);
  endfunction

  function int random_slot();
    int unsigned n;
    n = (cfg.active_slots == 0) ? cfg.num_cores : cfg.active_slots;
    return int'($urandom_range(n - 1));
  endfunction

  // The line a slot is fetching, or one of the next lines.
  function logic [31:0] line_near(int slot);
    return {fetch[slot].pc[31:5], 5'd0} + 32'(32 * $urandom_range(3));
  endfunction

  // Reset for `cycles` cycles, applied by the cycle loop after the transfers of the edge.
  function void request_reset(int unsigned cycles);
    reset_request = cycles;
  endfunction

  function void start_reset(int unsigned cycles);
    reset_left     = cycles;
    if (port[0].trace_slot >= 0) begin
      $display("[%0d] reset for %0d cycles", cycle, cycles);
    end
    ctrl.rst_n     = 1'b0;
    resets++;
    ref_model.invalidate_all(cycle + 1);
    scheduled.delete();
    foreach (fetch[s]) begin
      fetch[s].reset();
      port[s].reset();
    end
    refill.reset();
  endfunction

  // Transfers at the edge of cycle t.
  function void observe(longint t);
    bit any_inval;
    if (!ctrl.s_rst_n) begin
      return;
    end
    any_inval = ctrl.s_inval;
    if (ctrl.s_inval && (port[0].trace_slot >= 0)) begin
      $display("[%0d] cluster invalidate", t);
    end
    foreach (fetch[s]) begin
      fetch[s].observe(t);
      port[s].observe(t);
      if (ic_vifs::fetch[s].s_flush || ctrl.s_inval) begin
        port[s].l0_invalidated();
        ref_model.invalidate(s, t);
      end
      any_inval |= ic_vifs::fetch[s].s_flush;
    end
    if (any_inval) begin
      ref_model.invalidate(ref_model.l1_observer(), t);
    end
    refill.observe(t);
    l1_lookups += ctrl.s_perf_lookup;
    l1_hits    += ctrl.s_perf_hit;
    l1_misses  += ctrl.s_perf_miss;
    l1_merges  += ctrl.s_perf_merge;
  endfunction

  function void apply_inval(int slot);
    if (slot < 0) begin
      ctrl.inval = 1'b1;
      invals++;
    end else begin
      ic_vifs::fetch[slot].flush = 1'b1;
      fetch[slot].kill_next      = 1'b1;   // a core redirects after fence.i
      flushes++;
    end
  endfunction

  // Events for the next edge.
  function void events(longint t);
    ctrl.inval = 1'b0;
    foreach (fetch[s]) begin
      ic_vifs::fetch[s].flush = 1'b0;
    end
    if (reset_left > 0) begin
      reset_left--;
      ctrl.rst_n = (reset_left == 0);
      return;
    end
    if (inval_now) begin
      apply_inval(-1);
      inval_now = 1'b0;
    end
    if (flush_now >= 0) begin
      apply_inval(flush_now);
      flush_now = -1;
    end
    for (int i = scheduled.size() - 1; i >= 0; i--) begin
      if (scheduled[i].due <= t + 1) begin
        apply_inval(scheduled[i].slot);
        scheduled.delete(i);
      end
    end
    if (!random_events) begin
      return;
    end
    if (chance_ppm(cfg.reset_ppm)) begin
      start_reset($urandom_range(6, 2));
      return;
    end
    if (chance_ppm(cfg.flush_ppm)) begin
      apply_inval(random_slot());
    end
    if (chance_ppm(cfg.inval_ppm)) begin
      apply_inval(-1);
    end
    if (chance_ppm(cfg.change_ppm)) begin
      inval_t iv;
      ref_model.change_line(line_near(random_slot()));
      changes++;
      iv.due  = t + 1 + longint'($urandom_range(cfg.change_inval_max));
      iv.slot = ($urandom_range(1) == 0) ? -1 : random_slot();
      scheduled.push_back(iv);
    end
    if (chance_ppm(cfg.shot_err_ppm)) begin
      logic [63:0] lo;
      lo = ref_model.axi_addr(line_near(random_slot()));
      if ($urandom_range(1) == 0) begin
        lo = lo + 64'(cfg.beat_bytes * $urandom_range(cfg.line_beats - 1));
        void'(mem.add_error(lo, lo + 64'(cfg.beat_bytes), 2'b10, 1, 1'b1, 1'b0));
      end else begin
        void'(mem.add_error(lo, lo + 64'd32, 2'b11, 1, 1'b1, 1'b0));
      end
      shot_errs++;
    end
  endfunction

  function void step();
    longint t;
    t = cycle;
    observe(t);
    if (reset_request > 0) begin
      start_reset(reset_request);
      reset_request = 0;
    end
    events(t);
    if (ctrl.rst_n) begin
      foreach (fetch[s]) begin
        fetch[s].drive();
      end
    end
    foreach (fetch[s]) begin
      if ((fetch[s].pending.size() > 0) && (t - fetch[s].last_progress > cfg.watchdog)) begin
        dl_common_tb_pkg::dl_tb_report::timeout(
          $sformatf("slot %0d: fetch %h accepted in cycle %0d unanswered at cycle %0d", s,
                    fetch[s].pending[0].addr, fetch[s].pending[0].accepted, t));
      end
    end
    cycle++;
  endfunction

  task main_loop();
    forever begin
      @(negedge ctrl.clk_i);
      step();
    end
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(negedge ctrl.clk_i);
  endtask

  // Stops the random streams and events and waits until nothing is in flight anywhere.
  task drain(int unsigned limit = 5000);
    int unsigned waited;
    random_events = 1'b0;
    foreach (fetch[s]) begin
      fetch[s].enabled = 1'b0;
    end
    waited = 0;
    while (!quiet() && (waited < limit)) begin
      wait_cycles(1);
      waited++;
    end
    rpt.check(quiet(), $sformatf({"not drained after %0d cycles: %0d reads open at the ",
                                  "memory"}, limit,
                                 mem.drv.reads_open));
  endtask

  function bit quiet();
    bit q;
    q = axi_idle && (mem.drv.outstanding() == 0) && (scheduled.size() == 0) && (reset_left == 0) &&
        (reset_request == 0);
    foreach (fetch[s]) begin
      q &= fetch[s].idle() && (port[s].in_flight() == 0);
    end
    return q;
  endfunction

  task run_test();
    ic_test test;
    case (cfg.test)
      "random":    test = ic_test_random::new();
      "merge":     test = ic_test_merge::new();
      "err":       test = ic_test_err::new();
      "perf_loop": test = ic_test_perf_loop::new();
      "perf_miss": test = ic_test_perf_miss::new();
      "alloc_order": test = ic_test_alloc_order::new();
      "hit_refill": test = ic_test_hit_refill::new();
      "cwf":       test = ic_test_cwf::new();
      "cwf_merge": test = ic_test_cwf_merge::new();
      "cwf_err":   test = ic_test_cwf_err::new();
      "fencei_refill": test = ic_test_fencei_refill::new();
      default: begin
        rpt.error($sformatf("unknown test %s", cfg.test));
        dl_common_tb_pkg::dl_tb_report::finish_all();
      end
    endcase
    test.configure(this);
    cfg.read_knobs();
    build();
    ctrl.rst_n      = 1'b0;
    ctrl.inval      = 1'b0;
    ctrl.upper_bits = cfg.upper_bits;
    foreach (fetch[s]) begin
      fetch[s].reset();
    end
    fork
      mem.run();
      main_loop();
    join_none
    reset_left = 5;
    wait_cycles(8);
    test.run(this);
    drain();
    report();
    test.check(this);
    rpt.summary();
    fetch_rpt.summary();
    port_rpt.summary();
    refill_rpt.summary();
    mem.rpt.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  endtask

  function void report();
    int unsigned answered;
    int unsigned errs;
    int unsigned kills;
    int unsigned stale;
    int unsigned hum;
    int unsigned demands;
    int unsigned prefetches;
    int unsigned withdrawn;
    int unsigned withdrawn_pf;
    answered   = 0;
    errs       = 0;
    kills      = 0;
    hum        = 0;
    demands    = 0;
    prefetches = 0;
    withdrawn  = 0;
    withdrawn_pf = 0;
    foreach (fetch[s]) begin
      answered   += fetch[s].answered;
      errs       += fetch[s].errs;
      kills      += fetch[s].kills;
      hum        += port[s].hits_under_miss;
      demands    += port[s].demands;
      prefetches += port[s].prefetches;
      withdrawn  += port[s].withdrawn;
      withdrawn_pf += port[s].withdrawn_pf;
      rpt.check((port[s].perf_misses == port[s].demands) &&
                (port[s].perf_prefetches == port[s].prefetches),
                $sformatf({"slot %0d: perf_miss_o / perf_prefetch_o pulsed %0d / %0d times for ",
                           "%0d / %0d requests taken by the L1"}, s, port[s].perf_misses,
                          port[s].perf_prefetches, port[s].demands, port[s].prefetches));
      rpt.check(fetch[s].perf_fetches == fetch[s].answered,
                $sformatf("slot %0d: perf_fetch_o pulsed %0d times for %0d responses", s,
                          fetch[s].perf_fetches, fetch[s].answered));
    end
    stale = ref_model.stale_served;
    $display("%s", $sformatf({{"%s: %0d cycles, %0d fetches answered (%0d err), %0d kills, %0d ",
                               "fence.i, %0d "},
              "cluster invalidates, %0d resets"},
             cfg.test, cycle, answered, errs, kills, flushes, invals, resets));
    $display("%s", $sformatf({{"%s: %0d image changes, %0d stale blocks served before their ",
                               "invalidate, %0d "},
              "one-time errors"},
             cfg.test, changes, stale, shot_errs));
    $display("%s", $sformatf({{"%s: L0/L1 %0d demands, %0d prefetches, %0d hits under a miss; ",
                               "L1 %0d lookups, "},
              "%0d hits, %0d misses, %0d merges"},
             cfg.test, demands, prefetches, hum, l1_lookups, l1_hits, l1_misses, l1_merges));
    $display("%s: %0d L1 requests replaced by a demand before ready (%0d prefetches)", cfg.test,
             withdrawn, withdrawn_pf);
    $display("%s: %0d refill ARs, at most %0d open at once", cfg.test, refill.ars,
             refill.max_open);
    $display("%s", mem.stats());
  endfunction
endclass
