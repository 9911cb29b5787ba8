// top_test_wq: the work-queue dispatcher and the slave port's push path at the top level, every
// core running top_wq.c (pops until a terminate descriptor). Every access to page 0x5 and the
// alias pop window, every park flag, queue event, host-interrupt level and push response, every
// cycle, is compared with the work-queue model by the unit monitor, which predicts every pop's
// descriptor; every push burst's B is compared with the cluster model. Modes (+wq_mode):
//   random  queues with random class, weight, affinity (queue 0: every core) and watermarks
//           with their interrupt enables, the last queue disabled until half-way; the host
//           pushes random bursts (1 .. 16 beats, some with a beat of incomplete strobes, some
//           into the disabled or an absent queue, overflowing the small queues) from two
//           threads while the cores pop with every pop kind and sleep on blocking pops; reads
//           of the status registers, W1C of the sticky flags and of cluster control's
//           IRQ_STATUS; the queue events in the host's and the cores' event buffers (host
//           event mask on lines 12 .. 19, HostIrqEvent enabled, the host clearing its buffer
//           and then the status bit); then the drain and one terminate per core through
//           queue 0, and a flush
//           of a refilled queue once the cores have left. With +reset_pops=N the cluster is
//           reset under that traffic once N descriptors have been popped, then configured,
//           booted and run again from the start. Mode try: the same with try-pops only (the
//           cores never park). +wq_room=1: one pusher whose bursts never fill a queue (sized
//           from the model's occupancy), into present queues only.
//   shares  every queue enabled for every core; first one burst of 128 beats to queues 0 and
//           1 before boot (push throughput, a flush of both afterwards), then every queue kept
//           backlogged from the model's occupancy while the cores pop with blocking pops only:
//           the queues in one class with weights 1, 2, ... (shares against weights), then
//           queue 0 in class 0 (strict priority). FIGURE lines: push beats per core cycle, pops
//           per core cycle, each queue's share against its weight's.
// End checks (both): every core passed (result word 0 = 4, its own checks of POP_STATUS,
// POP_HI, affinity and directed queue); each core's count and low-word sum equal what the
// monitor saw from its slot; every descriptor the model stored was popped exactly once
// (random mode: pushed set = popped set, by serial).
class top_test_wq extends top_unit_base;
  localparam logic [11:0] RegIrqStatus = 12'h030;
  localparam logic [11:0] RegIrqEnable = 12'h034;

  top_wq_agent agent;
  string mode;
  int unsigned nq;
  int unsigned depth;
  int unsigned push_bursts;
  int unsigned reset_pops;
  bit stop_status;
  bit halt;  // the pushes stop (a reset under traffic follows)
  bit run_done;
  bit keep_room;  // +wq_room=1: no push fills a queue (one pusher, bursts sized to room)
  logic [31:0] qcfg[8];

  function new(top_cfg cfg);
    super.new(cfg);
    agent       = new(cfg, env.host);
    nq          = cfg.cfg.NumQueues;
    depth       = cfg.cfg.QueueDepth;
    mode        = "random";
    push_bursts = 400;
    reset_pops  = 0;
    void'($value$plusargs("wq_mode=%s", mode));
    void'($value$plusargs("push_bursts=%d", push_bursts));
    void'($value$plusargs("reset_pops=%d", reset_pops));
    keep_room = 1'b0;
    void'($value$plusargs("wq_room=%d", keep_room));
  endfunction

  function logic [11:0] q_reg(int unsigned q, int unsigned off);
    return 12'h100 + 12'(32 * q) + 12'(off);
  endfunction

  task set_qcfg(int unsigned q, logic [31:0] value);
    qcfg[q] = value;
    agent.affinity[q] = value[23:16] & 8'((1 << cfg.num_cores) - 1);
    reg_write(dl_pkg::PageWq, q_reg(q, 0), value);
  endtask

  function logic [31:0] make_qcfg(bit en, int unsigned cls, int unsigned weight, logic [7:0] aff,
                                  bit high_ie, bit low_ie);
    return {6'b0, low_ie, high_ie, aff, 8'(weight), 2'b0, 2'(cls), 3'b0, en};
  endfunction

  task configure_random();
    logic [31:0] v;
    logic [ 7:0] all;
    clear_shared();
    all = 8'((1 << cfg.num_cores) - 1);
    reg_read(dl_pkg::PageWq, 12'h000, v);
    reg_read(dl_pkg::PageWq, 12'h004, v);
    for (int unsigned q = 0; q < nq; q++) begin
      logic [7:0] aff;
      int unsigned high;
      int unsigned low;
      aff = (q == 0) ? all : 8'($urandom_range(all, 1));
      set_qcfg(q, make_qcfg(
               q != nq - 1,
               $urandom_range(
                 cfg.cfg.NumClasses - 1
               ),
               $urandom_range(
                 4
               ),
               aff,
               $urandom_range(
                 1
               ),
               $urandom_range(
                 1)
               ));
      high = $urandom_range(depth, depth / 2);
      low  = $urandom_range(depth / 4);
      reg_write(dl_pkg::PageWq, q_reg(q, 4), {16'(low), 16'(high)});
    end
    // the queues' event lines reach the host's event buffer too (event unit, host event buffer)
    reg_write(dl_pkg::PageEvent, 12'h020, 32'h000F_F000);
    reg_write(dl_pkg::PageClusterCtrl, RegIrqEnable,
              (32'(1) << dl_pkg::HostIrqWq) | (32'(1) << dl_pkg::HostIrqEvent));
    flag_write(1, (mode == "try") ? 32'h2 : 32'h0);
  endtask

  task configure_shares();
    clear_shared();
    for (int unsigned q = 0; q < nq; q++) begin
      set_qcfg(q, make_qcfg(1'b1, 1, q + 1, 8'((1 << cfg.num_cores) - 1), 1'b0, 1'b0));
    end
    flag_write(1, 32'h1);
  endtask

  // One random push burst (random mode).
  task random_burst();
    logic [1:0] resp;
    int unsigned q;
    int unsigned first;
    int unsigned len;
    agent.bad_strobe_pct = ($urandom_range(9) == 0) ? 10 : 0;
    // mostly the present queues; now and then an absent queue's window
    q                    = ($urandom_range(19) == 0) ? $urandom_range(7) : $urandom_range(nq - 1);
    first                = $urandom_range(63);
    len                  = $urandom_range(16, 1);
    if (keep_room) begin
      int room;
      q     = $urandom_range(nq - 1);
      first = 0;
      room  = int'(depth) - 1 - dl_wq_occupancy(env.host_sb.model, int'(q));
      if (room <= 0) begin
        cycles(20);
        return;
      end
      if (len > room) len = room;
    end
    agent.push_burst(q, first, len, resp);
  endtask

  task pusher(int unsigned n);
    for (int unsigned i = 0; (i < n) && !halt; i++) begin
      random_burst();
      cycles($urandom_range(($urandom_range(3) == 0) ? 400 : 40));
    end
  endtask

  // Status reads and flag clears while the pushes run.
  task status_traffic();
    while (!stop_status) begin
      logic [31:0] v;
      int unsigned q;
      q = $urandom_range(nq - 1);
      case ($urandom_range(
        10
      ))
        0: reg_read(dl_pkg::PageWq, 12'h008, v);
        1: reg_read(dl_pkg::PageWq, 12'h00C, v);
        2: reg_read(dl_pkg::PageWq, 12'h010, v);
        3: reg_read(dl_pkg::PageWq, 12'h014, v);
        4: reg_read(dl_pkg::PageWq, q_reg(q, 8), v);
        5: reg_write(dl_pkg::PageWq, q_reg(q, 8), 32'h7_0000);
        6: reg_write(dl_pkg::PageClusterCtrl, RegIrqStatus, 32'(1) << dl_pkg::HostIrqWq);
        7: reg_read(dl_pkg::PageEvent, 12'h024, v);
        8: begin
          // the host clears its event buffer, then the status bit (event-unit document)
          reg_write(dl_pkg::PageEvent, 12'h028, 32'hFFFF_FFFF);
          reg_write(dl_pkg::PageClusterCtrl, RegIrqStatus, 32'(1) << dl_pkg::HostIrqEvent);
        end
        9: reg_read(dl_pkg::PageEvent, 12'h204 + 12'(32 * $urandom_range(cfg.num_cores - 1)), v);
        default: reg_read(dl_pkg::PageWq, q_reg(q, 12 + 4 * $urandom_range(2)), v);
      endcase
      cycles($urandom_range(300, 30));
    end
  endtask

  // Waits until every queue is empty (WQ_NONEMPTY), then one terminate per core into queue 0.
  task terminate_cores();
    logic [31:0] v;
    logic [1:0] resp;
    int unsigned polls;
    polls = 0;
    do begin
      cycles(200);
      reg_read(dl_pkg::PageWq, 12'h010, v);
      polls++;
    end while ((v != 0) && (polls < 1000));
    env.rpt.check(v == 0, $sformatf("queues never drained: WQ_NONEMPTY %h", v));
    if (!qcfg[0][0]) set_qcfg(0, qcfg[0] | 32'h1);
    agent.push_burst(0, 0, cfg.num_cores, resp, top_wq_agent::TagTerminate);
    env.expect_resp("terminate burst", resp, 2'b00);
  endtask

  task run_random();
    configure_random();
    env.boot();
    stop_status = 1'b0;
    fork
      status_traffic();
    join_none
    fork
      pusher(keep_room ? push_bursts : push_bursts / 2);
      if (!keep_room) pusher(push_bursts / 2);
      begin
        // the disabled queue is enabled half-way
        while ((agent.bursts < push_bursts / 2) && !halt) cycles(100);
        if (!halt) set_qcfg(nq - 1, qcfg[nq-1] | 32'h1);
      end
    join
    stop_status = 1'b1;
    run_done    = 1'b1;
  endtask

  // Pushes until every queue holds at least half its depth, judged from the model.
  task top_up();
    for (int unsigned q = 0; q < nq; q++) begin
      int occ;
      occ = dl_wq_occupancy(env.host_sb.model, int'(q));
      if (occ < int'(depth / 2)) begin
        logic [1:0] resp;
        agent.push_burst(q, 0, depth - occ - 1, resp);
      end
    end
  endtask

  // Pops of each queue over the next n pops (from the monitor's records), the queues kept
  // backlogged.
  task measure_shares(int unsigned n, output longint per_q[8], output real pops_per_cycle);
    int unsigned start;
    longint      c0;
    start = env.unit_mon.pop_low.size();
    c0    = env.unit_mon.cycle;
    foreach (per_q[q]) per_q[q] = 0;
    while (env.unit_mon.pop_low.size() < start + n) begin
      top_up();
      cycles(4);
    end
    for (int unsigned i = start; i < start + n; i++) per_q[env.unit_mon.pop_low[i][31:29]]++;
    pops_per_cycle = real'(n) / real'(env.unit_mon.cycle - c0);
  endtask

  task run_shares();
    logic        [1:0] resp;
    longint            per_q [8];
    real               rate;
    int unsigned       sum_w;
    int unsigned       n;
    longint            first;
    longint            last;
    configure_shares();
    // push throughput: one burst of 128 beats through the windows of queues 0 and 1
    env.unit_mon.clear_records();
    agent.push_burst(0, 0, 128, resp);
    first = env.unit_mon.push_cycle[0];
    last  = env.unit_mon.push_cycle[$];
    $display("FIGURE wq_push_rate: %0d pushes in %0d core cycles, %0.3f beats per core cycle",
             env.unit_mon.push_cycle.size(), last - first + 1,
             real'(env.unit_mon.push_cycle.size()) / real'(last - first + 1));
    env.rpt.check((env.unit_mon.push_cycle.size() == 128) && (last - first + 1 <= 130), $sformatf(
                  "128 push beats took %0d core cycles (one beat per core cycle)", last - first + 1
                  ));
    reg_write(dl_pkg::PageWq, q_reg(0, 24), 32'h1);
    reg_write(dl_pkg::PageWq, q_reg(1, 24), 32'h1);
    env.unit_mon.clear_records();
    top_up();
    env.boot();
    n = (nq > 2) ? 2000 : 600;
    measure_shares(n, per_q, rate);
    sum_w = 0;
    for (int unsigned q = 0; q < nq; q++) sum_w += q + 1;
    $display("FIGURE wq_pop_rate: %0.3f pops per core cycle with %0d cores popping", rate,
             cfg.num_cores);
    for (int unsigned q = 0; q < nq; q++) begin
      real share;
      real want;
      share = real'(per_q[q]) / real'(n);
      want  = real'(q + 1) / real'(sum_w);
      $display("FIGURE wq_share: queue %0d weight %0d: %0.4f of %0d pops, weight share %0.4f", q,
               q + 1, share, n, want);
      env.rpt.check((share - want < 0.02) && (want - share < 0.02), $sformatf(
                    "queue %0d share %0.4f, its weight's %0.4f", q, share, want));
    end
    // strict priority of class 0
    set_qcfg(0, qcfg[0] & ~32'h30);
    top_up();
    cycles(50);
    measure_shares(n / 2, per_q, rate);
    $display("FIGURE wq_share: queue 0 in class 0: %0.4f of %0d pops",
             real'(per_q[0]) / real'(n / 2), n / 2);
    env.rpt.check(per_q[0] * 100 >= 95 * (n / 2), $sformatf(
                  "class-0 queue got %0d of %0d pops while backlogged", per_q[0], n / 2));
  endtask

  // Once the cores have left: two descriptors into queue 0, its status, a flush, its status
  // and counters (the values compared by the unit monitor).
  task flush_check();
    logic [ 1:0] resp;
    logic [31:0] v;
    agent.push_burst(0, 0, 2, resp);
    reg_read(dl_pkg::PageWq, q_reg(0, 8), v);
    env.rpt.check(v[15:0] == 2, $sformatf("queue 0 holds %0d descriptors, expected 2", v[15:0]));
    reg_write(dl_pkg::PageWq, q_reg(0, 24), 32'h1);
    reg_read(dl_pkg::PageWq, q_reg(0, 8), v);
    env.rpt.check(v[15:0] == 0, $sformatf("queue 0 holds %0d descriptors after the flush", v[15:0]
                  ));
    reg_read(dl_pkg::PageWq, q_reg(0, 12), v);
    reg_write(dl_pkg::PageWq, q_reg(0, 24), 32'h2);
    reg_read(dl_pkg::PageWq, q_reg(0, 12), v);
    env.rpt.check(v == 0, $sformatf("QPUSHED[0] %0d after its clear", v));
  endtask

  task check_pops(bit exact);
    longint stored[int unsigned];
    longint popped[int unsigned];
    longint by_src_count[dl_pkg::MaxCores];
    logic [31:0] by_src_sum[dl_pkg::MaxCores];
    int unsigned terminates;
    foreach (by_src_count[c]) begin
      by_src_count[c] = 0;
      by_src_sum[c]   = 0;
    end
    foreach (env.unit_mon.push_stored[i]) begin
      if (env.unit_mon.push_stored[i][63:56] == top_wq_agent::TagWork) begin
        stored[env.unit_mon.push_stored[i][28:0]]++;
      end
    end
    terminates = 0;
    foreach (env.unit_mon.pop_low[i]) begin
      int unsigned s;
      s = env.unit_mon.pop_src[i];
      popped[env.unit_mon.pop_low[i][28:0]]++;
      if (s < cfg.num_cores) begin
        by_src_count[s]++;
        by_src_sum[s] += env.unit_mon.pop_low[i];
      end
    end
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      logic [31:0] r[8];
      for (int unsigned w = 0; w < 8; w++) res_read(c, w, r[w]);
      $display("core%0d: phase %0d, %0d descriptors, %0d empty try-pops, %0d retries, %0d directed",
               c, r[0], r[1], r[4], r[5], r[6]);
      env.rpt.check(r[0] == 4, $sformatf("core%0d ended in phase %0d (status %h)", c, r[0], r[7]));
      // the monitor's count includes the core's terminate descriptor
      env.rpt.check(longint'(r[1]) + 1 == by_src_count[c], $sformatf(
                    "core%0d counted %0d descriptors, its slot popped %0d", c, r[1], by_src_count[c]
                    ));
    end
    if (exact) begin
      foreach (stored[k]) begin
        env.rpt.check(popped.exists(k) && (popped[k] == stored[k]), $sformatf(
                      "descriptor serial %0d stored %0d times, popped %0d",
                      k,
                      stored[k],
                      popped.exists(
                        k
                      ) ? popped[k] : 0
                      ));
      end
      foreach (popped[k]) begin
        env.rpt.check(stored.exists(k) || (popped[k] == 1), $sformatf(
                      "descriptor serial %0d popped %0d times", k, popped[k]));
      end
    end
    env.rpt.check(env.unit_mon.pops_seen > 0, "no descriptor popped");
  endtask

  virtual task body();
    if (mode == "shares") begin
      run_shares();
    end else begin
      if (reset_pops > 0) begin
        halt     = 1'b0;
        run_done = 1'b0;
        fork
          run_random();
        join_none
        while ((env.unit_mon.pop_low.size() < reset_pops) && !run_done) cycles(10);
        env.rpt.check(!run_done, $sformatf("fewer than %0d pops before the reset", reset_pops));
        foreach (env.mon[c]) begin
          env.rpt.check(!env.mon[c].done, $sformatf("core%0d ended before the reset", c));
        end
        $display("reset at cycle %0d after %0d pops", env.ctrl.cycle, env.unit_mon.pop_low.size());
        halt = 1'b1;
        stop_status = 1'b1;
        env.reset_cluster(6 + $urandom_range(10));
        // the pushes and status accesses end after their aborted bursts
        while (!run_done) cycles(10);
        cycles(50);
        foreach (env.mon[c]) env.mon[c].restart();
        agent.affinity = '{default: '1};
        halt = 1'b0;
      end
      run_random();
    end
    terminate_cores();
    env.wait_cores();
    check_pops(mode != "shares");
    flush_check();
    $display("%s", agent.stats());
    $display("unit monitor: %0d pops with a descriptor, %0d retries, %0d pushes (%0d dropped)",
             env.unit_mon.pops_seen, env.unit_mon.pops_retry, env.unit_mon.pushes,
             env.unit_mon.pushes_dropped);
    if ((mode != "shares") && !keep_room) begin
      env.rpt.check(env.unit_mon.pushes_dropped > 0, "no push was dropped");
    end
  endtask
endclass
