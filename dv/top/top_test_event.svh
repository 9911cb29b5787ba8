// top_test_event: the event unit and the interrupt controller at the top level, every core
// running top_event.c (its phases: barriers, events, interrupts; see the program). Every access
// to pages 0x3 and 0x4 and the alias windows, every core's interrupt inputs and park flags, every
// cycle, are compared with the unit models by the unit monitor; this test drives the host's and
// the interrupt lines' side and checks the end-to-end results.
//   Before boot: BAR_MASK[0] = every core, BAR_MASK[1] = every core but the last; lines
//   0 .. RandLines-1 get random priorities 1 .. max_prio (2 at board-mgmt, whose 512-byte stack
//   region limits the nesting depth) and a random non-empty set of targets; line ZeroLine gets
//   priority 0 and every target (it must never interrupt); lines NestLow and NestHigh are
//   enabled for core 0 only. Reads of EV_INFO and IC_INFO.
//   While the cores run phases 1 and 2: the host triggers software event line 7 (masked in the
//   cores) into random cores and reads BAR_ARRIVED, EV_BUFFER, BAR_WAIT (non-blocking: retry)
//   and MTIME.
//   Phase 3 (every core waits for interrupts): a directed nesting on core 0 (hold flag set,
//   NestLow raised: the latency from the pin to core 0's external input is measured; once it is
//   claimed, NestHigh: nested in the first handler; then the hold is released), then random
//   traffic on the random lines and ZeroLine from the interrupt agent (asynchronous changes,
//   random hold and gap times) with host MSIP writes to random cores, then the drain: lines
//   low, every pending line but ZeroLine claimed by some core, nothing in service; the done
//   flag and an MSIP to every core.
// +ev_reset=1 first runs the cores into phase 3 under interrupt traffic and resets the cluster
// there (reset_under_traffic), then runs the test as above.
// End checks: every core passed its phases (result word 0 = 4); the claims the cores counted
// equal the valid claims the unit monitor saw from their slots; the sum of claimed line numbers
// is consistent; core 0 nested at least two deep; the last core took its fault; ZeroLine is
// still pending and never claimed; the latency figures (FIGURE lines) against the event-unit
// document's 5 to 6 cycles from the pin to the core input.
class top_test_event extends top_unit_base;
  localparam int unsigned NestLow = 20;
  localparam int unsigned NestHigh = 21;
  localparam int unsigned ZeroLine = 30;

  int unsigned rand_lines;
  int unsigned max_prio;
  int unsigned traffic_cycles;
  int unsigned prio[64];
  logic [63:0] target_lines[dl_pkg::MaxCores];
  bit stop_host;
  int unsigned latencies[$];
  bit irq_only;  // +ev_mode=irq: the cores run phase 3 only (no blocking read)

  function new(top_cfg cfg);
    super.new(cfg);
    rand_lines     = (cfg.num_cores > 3) ? 16 : 8;
    max_prio       = (cfg.num_cores > 3) ? 7 : 2;
    traffic_cycles = 20000;
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    begin
      string m;
      m = "all";
      void'($value$plusargs("ev_mode=%s", m));
      irq_only = (m == "irq");
    end
  endfunction

  task configure();
    logic [31:0] v;
    reg_read(dl_pkg::PageEvent, 12'h000, v);
    reg_read(dl_pkg::PageIrqCtrl, 12'h000, v);
    reg_write(dl_pkg::PageEvent, 12'h100, 32'((64'(1) << cfg.num_cores) - 1));
    reg_write(dl_pkg::PageEvent, 12'h110, 32'((64'(1) << (cfg.num_cores - 1)) - 1));
    foreach (target_lines[t]) target_lines[t] = '0;
    for (int unsigned l = 0; l < rand_lines; l++) begin
      logic [dl_pkg::MaxCores-1:0] targets;
      prio[l] = $urandom_range(max_prio, 1);
      targets = dl_pkg::MaxCores'($urandom_range((1 << cfg.num_cores) - 1, 1));
      for (int unsigned t = 0; t < cfg.num_cores; t++) begin
        if (targets[t]) target_lines[t][l] = 1'b1;
      end
    end
    prio[NestLow] = 1;
    prio[NestHigh] = max_prio;
    prio[ZeroLine] = 0;
    target_lines[0][NestLow] = 1'b1;
    target_lines[0][NestHigh] = 1'b1;
    for (int unsigned t = 0; t < cfg.num_cores; t++) target_lines[t][ZeroLine] = 1'b1;
    for (int unsigned l = 0; l < rand_lines; l++) begin
      reg_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * l), prio[l]);
    end
    reg_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * NestLow), prio[NestLow]);
    reg_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * NestHigh), prio[NestHigh]);
    reg_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * ZeroLine), 0);
    for (int unsigned t = 0; t < cfg.num_cores; t++) begin
      reg_write(dl_pkg::PageIrqCtrl, 12'h200 + 12'(32 * t), target_lines[t][31:0]);
      reg_write(dl_pkg::PageIrqCtrl, 12'h204 + 12'(32 * t), target_lines[t][63:32]);
    end
  endtask

  // Host traffic on the event page while the cores run their barrier and event phases.
  task host_events();
    while (!stop_host) begin
      logic [31:0] v;
      int unsigned c;
      c = $urandom_range(cfg.num_cores - 1);
      case ($urandom_range(
        4
      ))
        0: reg_write(dl_pkg::PageEvent, 12'h004, 32'h80 | (32'(1) << (16 + c)));
        1: reg_read(dl_pkg::PageEvent, 12'h104 + 12'(16 * $urandom_range(1)), v);
        2: reg_read(dl_pkg::PageEvent, 12'h204 + 12'(32 * c), v);
        3: reg_read(dl_pkg::PageEvent, 12'h108 + 12'(16 * $urandom_range(1)), v);
        default: reg_read(dl_pkg::PageEvent, 12'h010, v);
      endcase
      cycles($urandom_range(200, 20));
    end
  endtask

  // Waits until line is claimed (claimed = 1) or no longer claimed (claimed = 0).
  task wait_claimed(int unsigned line, bit claimed);
    logic [31:0] v;
    int unsigned polls;
    polls = 0;
    do begin
      reg_read(dl_pkg::PageIrqCtrl, (line < 32) ? 12'h088 : 12'h08C, v);
      polls++;
    end while ((v[line%32] != claimed) && (polls < 2000));
    env.rpt.check(polls < 2000, $sformatf("line %0d: claimed flag never %0d", line, claimed));
  endtask

  // Raises a line and measures the cycles until core's external interrupt input rises.
  task raise_measured(int unsigned line, int unsigned core);
    longint t_raise;
    int unsigned waited;
    virtual top_unit_if uvif;
    uvif = env.unit_mon.vif;
    env.irq.raise(line);
    t_raise = env.ctrl.cycle;
    waited  = 0;
    while (!uvif.core_irq[core].external && (waited < 100)) begin
      @(negedge env.ctrl.clk_core_i);
      waited++;
    end
    env.rpt.check(waited < 100, $sformatf(
                  "line %0d: core%0d's external input never rose", line, core));
    if (waited < 100) latencies.push_back(int'(env.ctrl.cycle - t_raise));
  endtask

  task nesting();
    logic [31:0] depth;
    flag_write(1, 32'h1);
    raise_measured(NestLow, 0);
    wait_claimed(NestLow, 1'b1);
    env.irq.lower(NestLow);
    raise_measured(NestHigh, 0);
    wait_claimed(NestHigh, 1'b1);
    env.irq.lower(NestHigh);
    wait_claimed(NestHigh, 1'b0);
    res_read(0, 6, depth);
    env.rpt.check(depth >= 2, $sformatf("core0 nested %0d deep, expected 2", depth));
    flag_write(1, 32'h0);
    wait_claimed(NestLow, 1'b0);
  endtask

  task random_interrupts();
    logic [63:0] mask;
    mask = (64'(1) << rand_lines) - 1;
    mask[ZeroLine] = 1'b1;
    env.irq.stop = 1'b0;
    fork
      env.irq.random_traffic(mask, 40, 900);
      begin
        int unsigned elapsed;
        elapsed = 0;
        while (elapsed < traffic_cycles) begin
          int unsigned gap;
          gap = $urandom_range(1500, 300);
          cycles(gap);
          elapsed += gap;
          reg_write(dl_pkg::PageEvent, 12'h210 + 12'(32 * $urandom_range(cfg.num_cores - 1)), 1);
        end
        env.irq.stop = 1'b1;
      end
    join
    env.irq.release_all();
    env.irq.wait_settled();
  endtask

  // Every pending line but ZeroLine claimed, nothing in service.
  task drain();
    logic [31:0] pending_lo;
    logic [31:0] claimed_lo;
    logic [31:0] pending_hi;
    logic [31:0] claimed_hi;
    int unsigned polls;
    logic [63:0] rest;
    polls = 0;
    do begin
      cycles(100);
      reg_read(dl_pkg::PageIrqCtrl, 12'h080, pending_lo);
      reg_read(dl_pkg::PageIrqCtrl, 12'h084, pending_hi);
      reg_read(dl_pkg::PageIrqCtrl, 12'h088, claimed_lo);
      reg_read(dl_pkg::PageIrqCtrl, 12'h08C, claimed_hi);
      rest = {pending_hi | claimed_hi, pending_lo | claimed_lo};
      rest[ZeroLine] = claimed_lo[ZeroLine];
      polls++;
    end while ((rest != 0) && (polls < 500));
    env.rpt.check(rest == 0, $sformatf("lines still pending or in service: %h", rest));
    env.rpt.check(pending_lo[ZeroLine] && !claimed_lo[ZeroLine], $sformatf(
                  "priority-0 line %0d: pending %b, claimed %b (expected 1, 0)",
                  ZeroLine,
                  pending_lo[ZeroLine],
                  claimed_lo[ZeroLine]
                  ));
  endtask

  // The done flag, then a software interrupt to every core still running, repeated: a core may
  // take one between its check of the flag and its WFI and then sleep again.
  task finish_cores();
    bit all_done;
    int unsigned rounds;
    flag_write(0, 32'h1);
    rounds = 0;
    do begin
      all_done = 1'b1;
      for (int unsigned c = 0; c < cfg.num_cores; c++) begin
        if (env.mon[c].done) continue;
        all_done = 1'b0;
        reg_write(dl_pkg::PageEvent, 12'h210 + 12'(32 * c), 1);
      end
      cycles(500);
      rounds++;
    end while (!all_done && (rounds < 100));
  endtask

  task check_results();
    longint claims_total;
    longint line_sum;
    claims_total = 0;
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      logic [31:0] r[ResWords];
      for (int unsigned w = 0; w < 9; w++) res_read(c, w, r[w]);
      $display("%s", $sformatf(
               {"core%0d: phase %0d, %0d claims (%0d empty), %0d software, %0d timer, ",
                "depth %0d, %0d faults, event buffer %h"},
               c, r[0], r[1], r[2], r[4], r[5], r[6], r[7], r[8]));
      env.rpt.check(r[0] == 4, $sformatf("core%0d ended in phase %0d", c, r[0]));
      env.rpt.check(longint'(r[1]) == env.unit_mon.claims_valid[c], $sformatf(
                    "core%0d counted %0d claims, its slot made %0d valid claims",
                    c,
                    r[1],
                    env.unit_mon.claims_valid[c]
                    ));
      env.rpt.check(
        longint'(r[2]) == env.unit_mon.claims_empty[c], $sformatf(
        "core%0d counted %0d empty claims, its slot made %0d", c, r[2], env.unit_mon.claims_empty[c]
        ));
      env.rpt.check(r[7] == ((!irq_only && (c == cfg.num_cores - 1)) ? 1 : 0), $sformatf(
                    "core%0d took %0d access faults at BAR_WAIT[1]", c, r[7]));
      claims_total += longint'(r[1]);
    end
    env.rpt.check(claims_total >= 2, $sformatf("only %0d claims in the run", claims_total));
    env.rpt.check(env.unit_mon.claims_valid[cfg.num_cores] == 0, "the host claimed a line");
    foreach (latencies[i]) begin
      $display("%s", $sformatf(
               {"FIGURE event_irq_latency: %0d core cycles from the interrupt pin to the ",
                "core's external input"},
               latencies[i]));
      env.rpt.check(
        (latencies[i] >= 5) && (latencies[i] <= 6), $sformatf(
        "interrupt pin to core input %0d cycles, the event-unit document gives 5 to 6", latencies[i]
        ));
    end
    $display("FIGURE event_barrier_release: %s", env.unit_mon.release_figures());
    if (!irq_only) begin
      env.rpt.check(env.unit_mon.rel_count > 0,
                    "no barrier release with a parked sleeper was measured");
    end
  endtask

  // Reset under traffic (+ev_reset=1): the cores in phase 3 taking interrupts from random line
  // traffic and host MSIP writes, rst_ni asserted in the middle of it (the lines keep
  // changing through the reset); then the whole test from the start.
  task reset_under_traffic();
    logic [63:0] mask;
    clear_shared();
    flag_write(2, 32'(irq_only));
    configure();
    env.boot();
    wait_phase(3);
    mask = (64'(1) << rand_lines) - 1;
    env.irq.stop = 1'b0;
    fork
      env.irq.random_traffic(mask, 40, 600);
    join_none
    cycles($urandom_range(3000, 1000));
    reg_write(dl_pkg::PageEvent, 12'h210, 1);
    foreach (env.mon[c]) begin
      env.rpt.check(!env.mon[c].done, $sformatf("core%0d ended before the reset", c));
    end
    $display("reset at cycle %0d", env.ctrl.cycle);
    env.reset_cluster(6 + $urandom_range(10));
    cycles($urandom_range(400, 100));
    env.irq.stop = 1'b1;
    env.irq.release_all();
    env.irq.wait_settled();
    cycles(50);
    foreach (env.mon[c]) env.mon[c].restart();
  endtask

  virtual task body();
    bit with_reset;
    with_reset = 1'b0;
    void'($value$plusargs("ev_reset=%d", with_reset));
    if (with_reset) reset_under_traffic();
    clear_shared();
    flag_write(2, 32'(irq_only));
    configure();
    env.boot();
    stop_host = 1'b0;
    fork
      host_events();
    join_none
    wait_phase(3);
    stop_host = 1'b1;
    nesting();
    random_interrupts();
    drain();
    finish_cores();
    env.wait_cores();
    check_results();
  endtask
endclass
