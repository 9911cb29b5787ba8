// top_test_wq_pop: the work-queue dispatcher's pop rate with every core popping at once. Before
// boot the host enables every queue for every core and fills each to its depth (descriptors:
// low word a serial from 1, high word 0xB0 << 24 | queue); then every core runs top_wq_pop.S,
// +pops_per_core try-pops back to back (the programs are built with that count), so that up to
// one pop per core is outstanding on the register bus. The queues hold more descriptors than
// the cores pop, so every pop finds one; the unit monitor compares every answer with the
// work-queue model.
// Measured at the dispatcher (dl_wq, by hierarchical reference: its waiting-pop vector and its
// pop strobe, work-queue document, Dispatch), every core cycle from the first cycle with a
// waiting pop to the last pop:
//   - pops per core cycle over that window (the cluster's rate, bound by the cores' round trip);
//   - the cycles with a waiting pop, and among them those with a pop: the document's one pop
//     per cycle means a pop in every such cycle (checked: every pop waits for its first
//     decision only while another core's pop is taken);
//   - the longest run of consecutive cycles with a pop, the mean and largest number of waiting
//     pops.
// FIGURE lines: `make perf_wq_pop`. Checks: the pops counted equal cores x pops_per_core; a pop
// in every cycle with a waiting pop.
class top_test_wq_pop extends top_unit_base;
  int unsigned pops_per_core;
  int unsigned depth;

  function new(top_cfg cfg);
    super.new(cfg);
    pops_per_core = 40;
    void'($value$plusargs("pops_per_core=%d", pops_per_core));
    depth = int'(cfg.cfg.QueueDepth);
  endfunction

  task fill();
    logic [ 1:0] resp;
    bit          aborted;
    int unsigned serial;
    serial = 1;
    for (int unsigned q = 0; q < cfg.cfg.NumQueues; q++) begin
      reg_write(dl_pkg::PageWq, 12'h100 + 12'(32 * q),
                {8'h0, 8'((1 << cfg.num_cores) - 1), 16'h0111});
      for (int unsigned i = 0; i < depth; i++) begin
        env.host.write(64'h21_0000 + 64'(32'h200 * q), 3, {8'hB0, 24'(q), 32'(serial)}, resp,
                       aborted);
        env.rpt.check((resp == 2'b00) && !aborted, $sformatf(
                      "push %0d into queue %0d answered %0d", serial, q, resp));
        serial++;
      end
    end
  endtask

  virtual task body();
    longint      first;
    longint      last;
    longint      cycle;
    int unsigned pops;
    int unsigned wait_cycles;
    int unsigned pop_wait_cycles;
    int unsigned run;
    int unsigned longest;
    longint      waiting_sum;
    int unsigned waiting_max;
    int unsigned want;
    bit          all_done;
    real         rate;
    want = cfg.num_cores * pops_per_core;
    env.rpt.check(want < cfg.cfg.NumQueues * depth, $sformatf(
                  "%0d pops do not leave a descriptor in the %0d stored", want,
                  cfg.cfg.NumQueues * depth));
    fill();
    env.boot();
    first = -1;
    last = -1;
    cycle = 0;
    pops = 0;
    wait_cycles = 0;
    pop_wait_cycles = 0;
    run = 0;
    longest = 0;
    waiting_sum = 0;
    waiting_max = 0;
    all_done = 1'b0;
    while (!all_done) begin
      int unsigned n_wait;
      bit          popped;
      @(negedge env.ctrl.clk_core_i);
      cycle++;
      n_wait = $countones($root.tb_top.u_dut.u_wq.waiting);
      popped = $root.tb_top.u_dut.u_wq.pop_valid === 1'b1;
      if ((first < 0) && (n_wait > 0)) first = cycle;
      if (first >= 0 && pops < want) begin
        if (n_wait > 0) begin
          wait_cycles++;
          if (popped) pop_wait_cycles++;
          waiting_sum += n_wait;
          if (n_wait > waiting_max) waiting_max = n_wait;
        end
      end
      if (popped) begin
        pops++;
        last = cycle;
        run++;
        if (run > longest) longest = run;
      end else begin
        run = 0;
      end
      all_done = 1'b1;
      foreach (env.mon[c]) all_done &= env.mon[c].done;
    end
    env.rpt.check(pops == want, $sformatf("%0d pops at the dispatcher, the cores issued %0d",
                                          pops, want));
    env.rpt.check(pop_wait_cycles == wait_cycles, $sformatf(
                  "a pop waited in %0d cycles without a pop (of %0d with a waiting pop)",
                  wait_cycles - pop_wait_cycles, wait_cycles));
    rate = (last > first) ? real'(pops) / real'(last - first + 1) : 0.0;
    $display("FIGURE wq_pop: %0d cores, %0d try-pops each: %0d pops in %0d core cycles, %.3f %s",
             cfg.num_cores, pops_per_core, pops, last - first + 1, rate,
             "pops per core cycle (first waiting pop to last pop)");
    $display("FIGURE wq_pop: a pop in %0d of %0d cycles with a waiting pop (%.3f); %s %0d; %s",
             pop_wait_cycles, wait_cycles,
             (wait_cycles > 0) ? real'(pop_wait_cycles) / real'(wait_cycles) : 0.0,
             "longest run of consecutive pops", longest, $sformatf(
             "waiting pops per such cycle: mean %.2f, max %0d",
             (wait_cycles > 0) ? real'(waiting_sum) / real'(wait_cycles) : 0.0, waiting_max));
  endtask
endclass
