// top_test_sl_unit: interrupt routing (+sl_unit=irq) and work-queue pops (+sl_unit=wq) while a
// group forms and splits at run time through split-lock (top_sl_unit.S with sw/boot.S and
// sw/split_lock.S on every core; Spike is not compared, as in top_test_split_lock, whose entry
// and exit figures and end checks this keeps). Triple 0 (+sl_kind=triple) or pair 0: core 0
// enters, runs its section as the group and leaves; h is the group's member 1. The group forms
// at the lock (core_helper of h rises at the event unit) and splits at the exit (it falls).
// * irq: lines LineMain0 and LineMain1 are enabled for target 0 (the group's logical core)
//   only, LineHelper0 and LineHelper1 for target h only; no core enables the external
//   interrupt, every claim polls. The host pulses LineMain0 and LineHelper0 once h's helper
//   interrupt is up (entry, before the lock), LineMain1 and LineHelper1 once the group has
//   formed. The group claims and completes LineMain0 and LineMain1 in its section; the helper
//   lines stay pending at target h while the group exists (IC_PENDING read by the host) and h
//   claims them back in its thread after the split. Every claim and every core slot's
//   interrupt inputs are compared cycle by cycle with the interrupt-controller model (unit
//   monitor), which follows core_helper.
// * wq: queue 0 has the affinity of logical core 0, queue 1 that of h. h's thread begins with
//   a blocking pop (parked when core 0 is let go); its helper interrupt withdraws it (retry
//   value) and the thread re-issues it after the reload. The host pushes descriptor A into
//   queue 0 once h's helper interrupt is up (core 0 sleeps in dl_split_enter, nobody pops it),
//   and, once the group has formed and parked its second pop, C into queue 1 (which nobody
//   may pop while the group exists: QSTATUS occupancy 1 read back) and B into queue 0. The
//   group pops A and B in its section, h pops C after the split. Every pop is compared with
//   the work-queue model (unit monitor).
// Checks: exit values, every helper's resume, the mode register's fields, SPLIT_STATUS and SP at
// the end (the mode-switch figures are printed, not checked), the order of the host's actions
// against the group's forming and splitting, each core's claimed lines or popped descriptors
// (its result words), the claims answered (one per line) and the queues empty at the end.
class top_test_sl_unit extends top_test_split_lock;
  localparam int unsigned LineMain0 = 3;
  localparam int unsigned LineHelper0 = 4;
  localparam int unsigned LineMain1 = 5;
  localparam int unsigned LineHelper1 = 6;
  localparam logic [31:0] OffGo = 32'h14;
  localparam logic [31:0] OffWant = 32'h1C;
  localparam logic [31:0] OffGot = 32'h20;
  localparam logic [31:0] OffClaims = 32'h24;
  localparam logic [31:0] OffDesc = 32'h40;
  localparam int unsigned FlagWords = 24;

  bit          irq_mode;
  longint      t_form;
  longint      t_split;
  longint      t_first;   // the host's action of the entry (pulse or push)
  longint      t_second;  // its action with the group formed
  logic [31:0] want[MaxCores];
  logic [63:0] desc_a;
  logic [63:0] desc_b;
  logic [63:0] desc_c;

  function new(top_cfg cfg);
    string what;
    super.new(cfg);
    what = "irq";
    void'($value$plusargs("sl_unit=%s", what));
    irq_mode = what == "irq";
    h        = triple ? triple_member(0, 1) : pair_member(0, 1);
    t_form   = -1;
    t_split  = -1;
    t_first  = -1;
    t_second = -1;
    foreach (want[c]) want[c] = '0;
    if (irq_mode) begin
      want[main_core] = (32'(1) << LineMain0) | (32'(1) << LineMain1);
      want[h]         = (32'(1) << LineHelper0) | (32'(1) << LineHelper1);
    end else begin
      want[main_core] = 2;
      want[h]         = 1;
    end
    desc_a = {32'hD000_0000, 32'hA000_0000};
    desc_b = {32'hD000_0001, 32'hA000_0001};
    desc_c = {32'hD001_0000 + 32'(h), 32'hA001_0000 + 32'(h)};
  endfunction

  // The group's forming and splitting as the event unit sees them (core_helper of h), and h's
  // helper interrupt at its slot.
  task watch_group();
    forever begin
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      if (t_hirq < 0 && inj.slot_in[h].irq.platform[dl_pkg::IrqPlatHelper] === 1'b1) begin
        t_hirq = env.ctrl.cycle;
        $display("[cycle %0d] helper interrupt of core %0d", t_hirq, h);
      end
      if (t_form < 0 && top_vifs::unit_if.core_helper[h] === 1'b1) begin
        t_form = env.ctrl.cycle;
        $display("[cycle %0d] the group has formed (core %0d a helper)", t_form, h);
      end
      if (t_form >= 0 && t_split < 0 && top_vifs::unit_if.core_helper[h] === 1'b0) begin
        t_split = env.ctrl.cycle;
        $display("[cycle %0d] the group has split", t_split);
      end
    end
  endtask

  function logic [63:0] flag_addr(int unsigned c, logic [31:0] off);
    return cfg.slv_spm(cfg.spm_own(c) + SlWords + off);
  endfunction

  task flag_write(int unsigned c, logic [31:0] off, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(flag_addr(c, off), value, resp);
    grpt.check(resp === 2'b00, $sformatf("core %0d word +%h write: response %0d", c, off, resp));
  endtask

  task flag_read(int unsigned c, logic [31:0] off, output logic [31:0] value);
    logic [1:0] resp;
    env.host.read32(flag_addr(c, off), value, resp);
    grpt.check(resp === 2'b00, $sformatf("core %0d word +%h read: response %0d", c, off, resp));
  endtask

  // A line held high long enough for its gateway to take it (the pending flag stays set once
  // the line falls: event-unit document, Interrupt controller, Gateways).
  task pulse(int unsigned l0, int unsigned l1);
    env.irq.set_mask((64'(1) << l0) | (64'(1) << l1), 1'b1);
    repeat (2 * top_irq_agent::SettleCycles) @(posedge env.ctrl.clk_core_i);
    env.irq.set_mask((64'(1) << l0) | (64'(1) << l1), 1'b0);
  endtask

  task push(int unsigned q, logic [63:0] d);
    logic [1:0] resp;
    bit         aborted;
    env.host.write(64'(dl_pkg::SlvPeriphOffset) + 64'({dl_pkg::PageWqPush, 12'(512 * q)}), 3, d,
                   resp, aborted);
    grpt.check(resp === 2'b00 && !aborted, $sformatf("push into queue %0d: response %0d", q,
                                                     resp));
  endtask

  // Waits until core slot c has had a register access outstanding (its blocking pop parked)
  // for 20 cycles.
  task wait_parked(int unsigned c, string what);
    int unsigned parked;
    int unsigned waited;
    parked = 0;
    waited = 0;
    while (parked < 20 && waited < 100000) begin
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      waited++;
      parked = (acc_pending[c] > 0) ? parked + 1 : 0;
    end
    grpt.check(parked >= 20, {"no parked pop: ", what});
  endtask

  // Waits for h's helper interrupt (what = 0) or the group's forming (1).
  task wait_for(int unsigned what);
    int unsigned waited;
    waited = 0;
    while (((what == 0) ? t_hirq : t_form) < 0 && waited < 100000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(((what == 0) ? t_hirq : t_form) >= 0, (what == 0) ?
               "h's helper interrupt never seen" : "the group never formed");
  endtask

  // The host's part while the group forms and while it exists.
  task host_irq();
    logic [31:0] value;
    wait_for(0);
    t_first = env.ctrl.cycle;
    pulse(LineMain0, LineHelper0);
    wait_for(1);
    repeat (40) @(posedge env.ctrl.clk_core_i);
    t_second = env.ctrl.cycle;
    pulse(LineMain1, LineHelper1);
    repeat (4) @(posedge env.ctrl.clk_core_i);
    host_read(dl_pkg::PageIrqCtrl, 12'h080, value);
    grpt.check(t_split < 0 && value[LineHelper0] === 1'b1 && value[LineHelper1] === 1'b1,
               $sformatf({"IC_PENDING_LO %h with the group formed (split at %0d): h's lines ",
                          "%0d, %0d pending expected"}, value, t_split, LineHelper0,
                         LineHelper1));
  endtask

  task host_wq();
    logic [31:0] value;
    wait_parked(h, "h's thread");
    flag_write(main_core, OffGo, 32'h1);
    wait_for(0);
    t_first = env.ctrl.cycle;
    push(0, desc_a);
    wait_for(1);
    wait_parked(main_core, "the group's second pop");
    t_second = env.ctrl.cycle;
    push(1, desc_c);
    host_read(dl_pkg::PageWq, 12'h108 + 12'(32 * 1), value);
    grpt.check(t_split < 0 && value[15:0] === 16'd1, $sformatf(
               "QSTATUS[1] %h with the group formed (split at %0d): occupancy 1 expected",
               value, t_split));
    push(0, desc_b);
  endtask

  // Each core's result words against what the host made it claim or pop.
  task check_results();
    logic [31:0] value;
    for (int unsigned c = 0; c < n; c++) begin
      flag_read(c, OffGot, value);
      if (irq_mode) begin
        grpt.check(value === want[c], $sformatf("core %0d claimed lines %h, expected %h", c, value,
                                                want[c]));
        flag_read(c, OffClaims, value);
        grpt.check(value === 32'($countones(want[c])), $sformatf(
                   "core %0d: %0d claims answered, expected %0d", c, value, $countones(want[c])));
      end else begin
        grpt.check(value === want[c], $sformatf("core %0d made %0d pops, expected %0d", c, value,
                                                want[c]));
        for (int unsigned i = 0; i < want[c]; i++) begin
          logic [63:0] d;
          logic [63:0] exp;
          flag_read(c, OffDesc + 32'(8 * i), d[31:0]);
          flag_read(c, OffDesc + 32'(8 * i) + 4, d[63:32]);
          exp = (c == h) ? desc_c : ((i == 0) ? desc_a : desc_b);
          grpt.check(d === exp, $sformatf("core %0d pop %0d: %h, expected %h", c, i, d, exp));
        end
      end
    end
    if (!irq_mode) begin
      for (int unsigned q = 0; q < 2; q++) begin
        host_read(dl_pkg::PageWq, 12'h108 + 12'(32 * q), value);
        grpt.check(value[15:0] === 16'd0, $sformatf("QSTATUS[%0d] %h at the end", q, value));
      end
    end else begin
      host_read(dl_pkg::PageIrqCtrl, 12'h080, value);
      grpt.check(value === 32'h0, $sformatf("IC_PENDING_LO %h at the end", value));
      host_read(dl_pkg::PageIrqCtrl, 12'h088, value);
      grpt.check(value === 32'h0, $sformatf("IC_CLAIMED_LO %h at the end", value));
    end
    // the host's actions: the first one after h's helper interrupt and before the lock, the
    // second one while the group existed
    grpt.check(t_hirq >= 0 && t_first >= t_hirq && t_first < t_form, $sformatf(
               "entry action at %0d: helper interrupt %0d, group formed %0d", t_first, t_hirq,
               t_form));
    grpt.check(t_second > t_form && t_split > t_second, $sformatf(
               "action with the group at %0d: formed %0d, split %0d", t_second, t_form, t_split));
  endtask

  virtual task body();
    longint back;
    bit     all_done;
    for (int unsigned c = 0; c < n; c++) begin
      env.mon[c].sb.enabled = 1'b0;  // no Spike trace for this program
      thread_lo[c] = env.prog_symbol(c, "tb_sl_thread_begin");
      thread_hi[c] = env.prog_symbol(c, "tb_sl_thread_end");
    end
    pc_enter = env.prog_symbol(main_core, "tb_sl_enter");
    pc_crit  = env.prog_symbol(main_core, "tb_sl_critical");
    pc_exit  = env.prog_symbol(main_core, "tb_sl_exit");
    for (int unsigned c = 0; c < n; c++) begin
      automatic int unsigned cc = c;
      fork
        watch(cc);
      join_none
    end
    fork
      watch_group();
      forever begin
        @(posedge inj.clk_core_i);
        #0.3;
        if (!env.in_reset && env.ctrl.rst_n === 1'b1) count_accesses();
      end
    join_none
    // the flag and result words start at 0; the cores write them without a Spike trace, so the
    // host scoreboard's model forgets them once the host's values are in
    for (int unsigned c = 0; c < n; c++) begin
      for (int unsigned w = 0; w < FlagWords; w++) flag_write(c, 32'(4 * w), 32'h0);
      flag_write(c, OffWant, want[c]);
    end
    repeat (2) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < n; c++) begin
      int flags;
      flags = env.host_sb.spm_offset(cfg.spm_own(c) + SlWords);
      for (int unsigned b = 0; b < FlagWords * 4; b++) begin
        if (b / 4 != OffWant / 4) dl_cluster_model_spm_forget(env.host_sb.model, flags + int'(b));
      end
    end
    if (irq_mode) begin
      // priorities 1 .. 4; each target enables its own lines only
      host_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * LineMain0), 32'd1);
      host_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * LineHelper0), 32'd2);
      host_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * LineMain1), 32'd3);
      host_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * LineHelper1), 32'd4);
      host_write(dl_pkg::PageIrqCtrl, 12'h200 + 12'(32 * main_core), want[main_core]);
      host_write(dl_pkg::PageIrqCtrl, 12'h200 + 12'(32 * h), want[h]);
    end else begin
      // QCFG: EN, class 1, weight 1, the affinity of one logical core
      host_write(dl_pkg::PageWq, 12'h100, 32'h1 | (32'h1 << 4) | (32'h1 << 8) |
                 (32'(1 << main_core) << 16));
      host_write(dl_pkg::PageWq, 12'h120, 32'h1 | (32'h1 << 4) | (32'h1 << 8) |
                 (32'(1 << h) << 16));
    end
    env.boot();
    if (irq_mode) begin
      flag_write(main_core, OffGo, 32'h1);
      host_irq();
    end else begin
      host_wq();
    end
    all_done = 1'b0;
    while (!all_done && env.ctrl.cycle < 400000) begin
      @(posedge env.ctrl.clk_core_i);
      all_done = 1'b1;
      for (int unsigned c = 0; c < n; c++) all_done &= env.mon[c].done;
    end
    grpt.check(all_done, "not every core reached its exit");
    for (int unsigned c = 0; c < n; c++) begin
      grpt.check(env.mon[c].exit_value == 32'h1, $sformatf(
                 "core%0d exit value %h, expected 1 (pass)", c, env.mon[c].exit_value));
    end
    back = -1;
    for (int unsigned c = 0; c < n; c++) begin
      if (!members[c] || c == main_core) continue;
      grpt.check(t_back[c] >= 0, $sformatf("helper %0d never resumed its thread", c));
      if (t_back[c] - t_exit > back) back = t_back[c] - t_exit;
    end
    grpt.check(t_enter >= 0 && t_crit >= 0 && t_exit >= 0, $sformatf(
               "measurement points: enter %0d critical %0d exit %0d", t_enter, t_crit, t_exit));
    begin
      string what;
      string kind_name;
      what      = irq_mode ? "interrupt routing" : "queue pops";
      kind_name = triple ? "triple" : "dual";
      $display("mode switch with %s: independent to %s %0d cycles, back %0d cycles", what,
               kind_name, t_crit - t_enter, back);
    end
    check_results();
    hmr_expect("mode register at the end", triple ? HmrTripleMode0 : HmrPairMode0, 32'h0,
               32'h0000_0033);
    hmr_expect("SPLIT_STATUS at the end", HmrSplitStatus, 32'h0);
    for (int unsigned c = 0; c < n; c++) begin
      hmr_expect($sformatf("SP[%0d] at the end", c), HmrSp0 + 12'(4 * c), 32'h0);
    end
    finish();
  endtask
endclass
