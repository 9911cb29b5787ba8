// top_test_split_lock: a mission-critical section entered and left at run time by sw/boot.S and
// sw/split_lock.S (top_sl_switch.S on every core; Spike is not compared: the helper interrupt
// and the redundancy unit's registers are outside Spike's platform). Triple 0 (+sl_kind=triple)
// or pair 0 (+sl_kind=pair): core 0 enters with dl_split_enter while the helpers run their own
// threads, runs the critical section as the group and leaves with dl_split_exit; the helpers
// save their state on their stacks at the helper interrupt, are locked into the group, cleared
// at the exit, reload their state in the boot code and resume their threads. The test bench
// watches every core's commits: entry = cycles from core 0's commit of tb_sl_enter (the call of
// dl_split_enter, which writes the mode register) to its first commit of tb_sl_critical; back =
// cycles from core 0's commit of tb_sl_exit (the call of dl_split_exit) to the last helper's
// first commit in its thread (tb_sl_thread .. tb_sl_thread_end). It prints both figures and, for
// a triple, fails above the requirements' targets (450 and 200 cycles). With +sl_barrier (the
// program's SL_BARRIER build) every core but 0 first waits at barrier 0 (participants: every
// core) with a 64-byte buffer on its stack; once a helper has been parked there for 20 cycles
// the host starts a DMA copy of a pattern from fabric memory into that helper's buffer and
// lets core 0 enter (its go word), so that the mode switch happens while the helper sleeps at
// the barrier and the DMA writes its stack (requirements, corner cases). Checks: every core's
// exit value (the critical section's sum, every kept register, the DMA buffer, the barrier
// answers, the entry accepted), no fault output, the DMA descriptor's completion status OK, and
// at the end the mode register independent with no split-lock state and every SP register 0.
class top_test_split_lock extends top_group_base;
  localparam int unsigned EntryTarget = 450;
  localparam int unsigned BackTarget = 200;
  localparam logic [11:0] HmrSp0 = 12'h080;
  localparam logic [11:0] HmrSplitStatus = 12'h060;
  localparam logic [31:0] SlWords = 32'h100;

  bit                 triple;
  bit                 barrier;
  logic        [ 7:0] members;
  int unsigned        main_core;
  logic        [31:0] pc_enter;
  logic        [31:0] pc_crit;
  logic        [31:0] pc_exit;
  logic        [31:0] thread_lo    [MaxCores];
  logic        [31:0] thread_hi    [MaxCores];
  longint             t_enter;
  longint             t_crit;
  longint             t_exit;
  longint             t_exit_write;
  longint             t_back       [MaxCores];

  function new(top_cfg cfg);
    string kind;
    super.new(cfg);
    kind = "triple";
    void'($value$plusargs("sl_kind=%s", kind));
    triple    = kind == "triple";
    barrier   = $test$plusargs("sl_barrier");
    members   = triple ? triple_mask(0) : pair_mask(0);
    main_core = 0;
    t_enter   = -1;
    t_crit    = -1;
    t_exit    = -1;
    t_exit_write = -1;
    foreach (t_back[c]) t_back[c] = -1;
  endfunction

  // Every core's commits: the cycles of the measurement's points.
  task watch(int unsigned c);
    forever begin
      @(negedge top_vifs::trace[c].clk_i);
      for (int s = 0; s < 2; s++) begin
        logic [31:0] pc;
        if (top_vifs::trace[c].trace[s].valid !== 1'b1) continue;
        pc = top_vifs::trace[c].trace[s].pc;
        if (c == main_core) begin
          if (pc == pc_enter && t_enter < 0) t_enter = env.ctrl.cycle;
          if (pc == pc_crit && t_enter >= 0 && t_crit < 0) t_crit = env.ctrl.cycle;
          if (t_exit >= 0 && t_exit_write < 0 && pc != pc_exit) t_exit_write = env.ctrl.cycle;
          if (pc == pc_exit && t_crit >= 0 && t_exit < 0) t_exit = env.ctrl.cycle;
        end else if (members[c] && t_exit >= 0 && t_back[c] < 0 && pc >= thread_lo[c] &&
                     pc < thread_hi[c]) begin
          t_back[c] = env.ctrl.cycle;
        end
      end
    end
  endtask

  task host_write(dl_pkg::dl_page_e page, logic [11:0] offset, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(page, offset), value, resp);
    grpt.check(resp === 2'b00, $sformatf("page %0d +%h write: response %0d", page, offset, resp));
  endtask

  task host_read(dl_pkg::dl_page_e page, logic [11:0] offset, output logic [31:0] value);
    logic [1:0] resp;
    env.host.read32(cfg.slv_reg(page, offset), value, resp);
    grpt.check(resp === 2'b00, $sformatf("page %0d +%h read: response %0d", page, offset, resp));
  endtask

  // The barrier and DMA case: a helper parked at barrier 0, then the DMA into its stack buffer
  // and core 0's go word.
  task barrier_dma();
    int unsigned h;
    logic [31:0] buf_addr;
    logic [1:0] resp;
    int unsigned parked;
    logic [31:0] src;
    h      = triple ? triple_member(0, 1) : pair_member(0, 1);
    parked = 0;
    while (parked < 20 && env.ctrl.cycle < 200000) begin
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      parked = (acc_pending[h] > 0) ? parked + 1 : 0;
    end
    grpt.check(parked >= 20, $sformatf("core %0d never parked at the barrier", h));
    env.host.read32(cfg.slv_spm(cfg.spm_own(h) + SlWords + 32'h10), buf_addr, resp);
    src = dl_pkg::FabricBase + 32'h000F_0000;
    for (int unsigned i = 0; i < 16; i++) begin
      logic [31:0] w;
      w = 32'hB000_0000 + (32'(h) << 16) + 32'(i);
      for (int b = 0; b < 4; b++) env.mem.image.write_byte(64'(src + 4 * i + b), w[8*b+:8]);
    end
    // the DMA document: staging SRC, DST, ROW_BYTES, ROWS, strides, then CH_PUSH of channel 0
    host_write(dl_pkg::PageDma, 12'h010, src);
    host_write(dl_pkg::PageDma, 12'h014, buf_addr);
    host_write(dl_pkg::PageDma, 12'h018, 32'd64);
    host_write(dl_pkg::PageDma, 12'h01C, 32'd1);
    host_write(dl_pkg::PageDma, 12'h020, 32'd0);
    host_write(dl_pkg::PageDma, 12'h024, 32'd0);
    host_write(dl_pkg::PageDma, 12'h104, 32'h1);
    env.host.write32(cfg.slv_spm(cfg.spm_own(main_core) + SlWords + 32'h14), 32'h1, resp);
    $display("[cycle %0d] DMA into core %0d's stack buffer %h started, core 0 goes",
             env.ctrl.cycle, h, buf_addr);
  endtask

  virtual task body();
    longint        back;
    logic   [31:0] value;
    bit            all_done;
    string         kind_name;
    string         barrier_name;
    for (int unsigned c = 0; c < n; c++) begin
      env.mon[c].sb.enabled = 1'b0;  // no Spike trace for this program
      thread_lo[c] = env.prog_symbol(c, "tb_sl_thread");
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
      forever begin
        @(posedge inj.clk_core_i);
        #0.3;
        if (!env.in_reset && env.ctrl.rst_n === 1'b1) count_accesses();
      end
    join_none
    // the programs' flag words start at 0 (the scratchpad's initial state is undefined)
    for (int unsigned c = 0; c < n; c++) begin
      for (int unsigned w = 0; w < 6; w++) begin
        logic [1:0] resp;
        env.host.write32(cfg.slv_spm(cfg.spm_own(c) + SlWords + 32'(4 * w)), 32'h0, resp);
        grpt.check(resp === 2'b00, $sformatf("flag word %0d of core %0d: response %0d", w, c,
                                             resp));
      end
    end
    if (barrier) host_write(dl_pkg::PageEvent, 12'h100, 32'((64'(1) << n) - 1));
    env.boot();
    if (barrier) barrier_dma();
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
    kind_name    = triple ? "triple" : "dual";
    barrier_name = barrier ? " (barrier, DMA)" : "";
    back = -1;
    for (int unsigned c = 0; c < n; c++) begin
      if (!members[c] || c == main_core) continue;
      grpt.check(t_back[c] >= 0, $sformatf("helper %0d never resumed its thread", c));
      if (t_back[c] - t_exit > back) back = t_back[c] - t_exit;
    end
    grpt.check(t_enter >= 0 && t_crit >= 0 && t_exit >= 0, $sformatf(
               "measurement points: enter %0d critical %0d exit %0d", t_enter, t_crit, t_exit));
    $display(
      "%s",
      $sformatf(
        {"FIGURE mode switch %s%s: independent to %s %0d cycles (target <= %0d), back %0d cycles ",
         "(target <= %0d)"}, kind_name, barrier_name, kind_name, t_crit - t_enter, EntryTarget,
          back, BackTarget));
    // the part of the way back after the mode register's write (dl_split_exit's store, the
    // commit after the call), for reference
    $display("mode switch back from dl_split_exit's mode-register store: %0d cycles",
             back - (t_exit_write - t_exit));
    if (triple) begin
      grpt.check(t_crit - t_enter <= EntryTarget, $sformatf(
                 "independent to triple took %0d cycles", t_crit - t_enter));
      grpt.check(back <= BackTarget, $sformatf("back to independent took %0d cycles", back));
    end
    if (barrier) begin
      // CH_DONE_HEAD: [2:0] STATUS 1 (OK), [31:16] TAG 1
      host_read(dl_pkg::PageDma, 12'h110, value);
      grpt.check(value[2:0] === 3'd1 && value[31:16] === 16'd1, $sformatf(
                 "DMA channel 0 CH_DONE_HEAD %h, expected status OK, tag 1", value));
    end
    hmr_expect("mode register at the end", triple ? HmrTripleMode0 : HmrPairMode0, 32'h0,
               32'h0000_0033);
    hmr_expect("SPLIT_STATUS at the end", HmrSplitStatus, 32'h0);
    for (int unsigned c = 0; c < n; c++) begin
      hmr_expect($sformatf("SP[%0d] at the end", c), HmrSp0 + 12'(4 * c), 32'h0);
    end
    finish();
  endtask
endclass
