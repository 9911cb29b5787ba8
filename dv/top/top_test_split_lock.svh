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
// first commit in its thread (tb_sl_thread_begin .. tb_sl_thread_end: with +sl_barrier the
// thread resumes in its barrier wait, which it re-issues). It prints both figures as a FIGURE
// line at both presets; for a triple at flow-offload it fails above the requirements' targets
// (450 and 200 cycles), which the requirements measure at flow-offload only: at board-mgmt the
// figures are printed and not checked. With +sl_barrier (the
// program's SL_BARRIER build) every core but 0 first waits at barrier 0 (participants: every
// core) with a 64-byte buffer on its stack; once all of them have been parked there for 20
// cycles the host pushes DMA descriptors that copy each waiting core's pattern from fabric
// memory into its buffer (the helper h = member 1 of the group last, on channel 0, and again
// and again until the group runs its section) and lets core 0 enter (its go word), so that the
// mode switch happens while the helper sleeps at the barrier and the DMA writes its stack
// (requirements, corner cases); each core's DMA word tells its thread that its DMA has ended.
// Checks: every core's exit value (the critical section's sum, every kept register, the DMA
// buffer, the barrier answers, the entry accepted), every helper's resumed thread, no fault
// output, every DMA descriptor's
// completion status OK with its tag in push order, h's first descriptor pushed before h's helper
// interrupt, DMA writes between that interrupt and the group's first instruction of the section
// and one of h's descriptors ended after it (the corner case took place), h parked at the
// barrier in the cycle before its helper interrupt reached its slot and its wait answered (the
// withdraw) after that and before the section, every waiting core outside the group parked
// from then until the exit, every waiting core's buffer read back through the slave port equal
// to its pattern; at the end GROUP_STATUS 0 and PAIR_MODE[0] and TRIPLE_MODE[0] 0 (no group,
// IDLE, nothing requested, rejected, aborted, held or outvoted), no split-lock state, every SP
// register 0, and, where the test allows no fault output, an empty fault log.
class top_test_split_lock extends top_group_base;
  localparam int unsigned EntryTarget = 450;
  localparam int unsigned BackTarget = 200;
  localparam logic [11:0] HmrSp0 = 12'h080;
  localparam logic [11:0] HmrSplitStatus = 12'h060;
  localparam logic [31:0] SlWords = 32'h100;
  localparam logic [31:0] SlDmaRows = 32'd8;

  bit                 triple;
  bit                 barrier;
  logic        [ 7:0] members;
  int unsigned        main_core;
  logic        [31:0] pc_enter;
  logic        [31:0] pc_crit;
  logic        [31:0] pc_exit;
  logic        [31:0] thread_lo       [MaxCores];
  logic        [31:0] thread_hi       [MaxCores];
  longint             t_enter;
  longint             t_crit;
  longint             t_exit;
  longint             t_exit_write;
  longint             t_back          [MaxCores];
  // the barrier and DMA case: the helper whose stack the corner case is about, the DMA
  // descriptors pushed per channel with their tags, the cycles of the push of h's descriptor,
  // of h's helper interrupt and of the end of h's descriptor
  int unsigned        h;
  int unsigned        dma_channels;
  int unsigned        dma_expect      [       4] [$];
  int unsigned        dma_left        [MaxCores];
  bit                 dma_finished;
  int unsigned        ch0_others;
  longint             dma_words;
  longint             t_dma_push;
  longint             t_dma_last_push;
  longint             t_hirq;
  longint             t_dma_done;
  // each waiting core's buffer address; h parked in the cycle before its helper interrupt, the
  // first cycle after it with h's wait answered; the first cycle before the exit in which a
  // waiting core outside the group was not parked, and that core
  logic        [31:0] buf_addr        [MaxCores];
  bit                 h_parked;
  longint             t_h_wake;
  longint             t_other_left;
  int unsigned        other_left;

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
    t_dma_push = -1;
    t_dma_last_push = -1;
    dma_finished = 1'b0;
    ch0_others = 0;
    dma_words = 0;
    foreach (dma_left[c]) dma_left[c] = 0;
    t_hirq = -1;
    t_dma_done = -1;
    h_parked = 1'b0;
    t_h_wake = -1;
    t_other_left = -1;
    other_left = 0;
    foreach (buf_addr[c]) buf_addr[c] = '0;
    dma_channels = cfg.cfg.DmaChannels;
    h = 0;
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

  task host_read(dl_pkg::dl_page_e page, logic [11:0] offset, output logic [31:0] value);
    logic [1:0] resp;
    env.host.read32(cfg.slv_reg(page, offset), value, resp);
    grpt.check(resp === 2'b00, $sformatf("page %0d +%h read: response %0d", page, offset, resp));
  endtask

  // The barrier and DMA case. Once every core but 0 has been parked at barrier 0 for 20 cycles:
  // one 1-row descriptor into the stack buffer of each of them but the helper h (channel i mod
  // channels), then descriptors of SlDmaRows rows into h's buffer on channel 0, and core 0's go
  // word. dma_feed keeps h's descriptors coming (at most one queued behind the active one) until
  // the group runs the section, so that the DMA writes h's stack from before its helper
  // interrupt through the lock at either preset's DMA rate, and then lets the rest drain.
  task barrier_dma();
    logic [1:0] resp;
    int unsigned parked;
    int unsigned k;
    h      = triple ? triple_member(0, 1) : pair_member(0, 1);
    parked = 0;
    while (parked < 20 && env.ctrl.cycle < 200000) begin
      bit all_parked;
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      all_parked = 1'b1;
      for (int unsigned c = 0; c < n; c++) begin
        if (c != main_core && acc_pending[c] == 0) all_parked = 1'b0;
      end
      parked = all_parked ? parked + 1 : 0;
    end
    grpt.check(parked >= 20, "not every core but 0 parked at the barrier");
    k = 0;
    for (int unsigned i = 1; i <= n; i++) begin
      int unsigned c;
      c = (h + i) % n;  // h last
      if (c == main_core) continue;
      dma_stage(c, (c == h) ? SlDmaRows : 32'd1);
      dma_push(c == h ? 0 : k % dma_channels, c);
      if (c != h && k % dma_channels == 0) ch0_others++;
      if (c == h) t_dma_push = env.ctrl.cycle;
      k++;
    end
    env.host.write32(cfg.slv_spm(cfg.spm_own(main_core) + SlWords + 32'h14), 32'h1, resp);
    $display("[cycle %0d] DMA into the stack buffers of cores 1 .. %0d started, core 0 goes",
             env.ctrl.cycle, n - 1);
    fork
      watch_hirq();
      watch_waits();
      dma_feed();
    join_none
  endtask

  // From the DMA's start to the exit: h's wait parked in the cycle before its helper interrupt
  // reaches its slot and answered after it (the withdraw), and every waiting core outside the
  // group parked throughout (its wait is answered only once core 0 arrives, after the exit).
  task watch_waits();
    int h_prev;
    bit irq_seen;
    h_prev   = acc_pending[h];
    irq_seen = 1'b0;
    while (t_exit < 0 && env.ctrl.cycle < 400000) begin
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      if (!irq_seen && inj.slot_in[h].irq.platform[dl_pkg::IrqPlatHelper] === 1'b1) begin
        irq_seen = 1'b1;
        h_parked = h_prev > 0;
      end
      if (irq_seen && t_h_wake < 0 && acc_pending[h] == 0) t_h_wake = env.ctrl.cycle;
      h_prev = acc_pending[h];
      for (int unsigned c = 0; c < n; c++) begin
        if (members[c] || c == main_core || t_other_left >= 0) continue;
        if (acc_pending[c] == 0) begin
          t_other_left = env.ctrl.cycle;
          other_left   = c;
        end
      end
    end
  endtask

  // The staging registers for a copy of core c's 64-byte pattern into its buffer, rows times
  // (both strides 0); the pattern goes into fabric memory.
  task dma_stage(int unsigned c, logic [31:0] rows);
    logic [31:0] src;
    logic [ 1:0] resp;
    bit          in_spm;
    env.host.read32(cfg.slv_spm(cfg.spm_own(c) + SlWords + 32'h10), buf_addr[c], resp);
    in_spm = buf_addr[c] >= dl_pkg::SpmBase &&
             buf_addr[c] + 64 <= dl_pkg::SpmBase + cfg.spm_bytes;
    grpt.check(resp === 2'b00 && in_spm, $sformatf(
               "core %0d's buffer address %h (response %0d)", c, buf_addr[c], resp));
    src = dl_pkg::FabricBase + 32'h000F_0000 + 32'(64 * c);
    for (int unsigned w = 0; w < 16; w++) begin
      logic [31:0] word;
      word = pattern(c, w);
      for (int b = 0; b < 4; b++) env.mem.image.write_byte(64'(src + 4 * w + b), word[8*b+:8]);
    end
    // the DMA document: staging SRC, DST, ROW_BYTES, ROWS, strides
    host_write(dl_pkg::PageDma, 12'h010, src);
    host_write(dl_pkg::PageDma, 12'h014, buf_addr[c]);
    host_write(dl_pkg::PageDma, 12'h018, 32'd64);
    host_write(dl_pkg::PageDma, 12'h01C, rows);
    host_write(dl_pkg::PageDma, 12'h020, 32'd0);
    host_write(dl_pkg::PageDma, 12'h024, 32'd0);
  endtask

  // Word w of core c's pattern (the program's check has the same formula).
  function logic [31:0] pattern(int unsigned c, int unsigned w);
    return 32'hB000_0000 + (32'(c) << 16) + 32'(w);
  endfunction

  // CH_PUSH of the staged descriptor with tag c; the tag is expected in that channel's order.
  task dma_push(int unsigned ch, int unsigned c);
    host_write(dl_pkg::PageDma, 12'h104 + 12'(32 * ch), 32'(c));
    dma_expect[ch].push_back(c);
    dma_left[c]++;
  endtask

  // h's helper interrupt at its slot; the completion events of channel 0 (after the others'
  // descriptors there, each one of h's), and the DMA's scratchpad write words from h's helper
  // interrupt to the section.
  task watch_hirq();
    int unsigned ch0_events;
    ch0_events = 0;
    while (!dma_finished) begin
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      if (t_hirq < 0 && inj.slot_in[h].irq.platform[dl_pkg::IrqPlatHelper] === 1'b1) begin
        t_hirq = env.ctrl.cycle;
      end
      if (top_dma_vifs::dma.s_event_pulse[0] === 1'b1) begin
        ch0_events++;
        if (ch0_events > ch0_others) t_dma_done = env.ctrl.cycle;
      end
      if (t_hirq >= 0 && t_crit < 0) begin
        for (int p = 0; p < 4; p++) dma_words += int'(top_dma_vifs::dma.s_spm_wr[p] === 1'b1);
      end
    end
  endtask

  // Every channel's completions in push order, each status OK with its tag, popped; h's
  // descriptors pushed again (staging unchanged) while the section has not begun and nothing is
  // queued on channel 0. A core's DMA word (+0x18) is set once its last descriptor has ended:
  // its thread checks its buffer only then.
  task dma_feed();
    logic   [31:0] value;
    bit            left;
    longint        limit;
    limit = env.ctrl.cycle + 100000;
    do begin
      left = 1'b0;
      for (int unsigned ch = 0; ch < dma_channels; ch++) begin
        if (dma_expect[ch].size() == 0 && !(ch == 0 && t_crit < 0)) continue;
        left = 1'b1;
        // CH_STATUS: [11:8] QUEUED, [15:12] DONE_COUNT
        host_read(dl_pkg::PageDma, 12'h10C + 12'(32 * ch), value);
        for (int unsigned i = 0; i < 32'(value[15:12]); i++) dma_pop(ch);
        if (ch == 0 && t_crit < 0 && value[11:8] == 4'd0) begin
          dma_push(0, h);
          t_dma_last_push = env.ctrl.cycle;
        end
      end
    end while (left && env.ctrl.cycle < limit);
    grpt.check(!left, "the DMA descriptors did not all end");
    dma_word(h);
    dma_finished = 1'b1;
  endtask

  task dma_pop(int unsigned ch);
    logic [31:0] value;
    int unsigned c;
    // CH_DONE_HEAD: [2:0] STATUS 1 (OK), [31:16] TAG
    host_read(dl_pkg::PageDma, 12'h110 + 12'(32 * ch), value);
    c = dma_expect[ch].pop_front();
    grpt.check(value[2:0] === 3'd1 && value[31:16] === 16'(c), $sformatf(
               "DMA channel %0d CH_DONE_HEAD %h, expected status OK, tag %0d", ch, value, c));
    host_write(dl_pkg::PageDma, 12'h114 + 12'(32 * ch), 32'h1);
    dma_left[c]--;
    if (dma_left[c] == 0 && c != h) dma_word(c);
  endtask

  task dma_word(int unsigned c);
    logic [1:0] resp;
    env.host.write32(cfg.slv_spm(cfg.spm_own(c) + SlWords + 32'h18), 32'h1, resp);
    grpt.check(resp === 2'b00, $sformatf("DMA word of core %0d: response %0d", c, resp));
  endtask

  // After the run: the DMA ended, and the corner case took place: h's first descriptor was
  // pushed before h's helper interrupt, the DMA wrote the scratchpad between that interrupt and
  // the group's first instruction of the section, and one of h's descriptors ended after it.
  task check_dma();
    string report;
    bit    dma_first;
    bit    dma_through;
    wait (dma_finished);
    report = $sformatf(
      "core %0d: DMA from cycle %0d, helper interrupt %0d, section %0d, ",
      h,
      t_dma_push,
      t_hirq,
      t_crit
    );
    report = {
      report,
      $sformatf("last push %0d, last end %0d, exit %0d, ", t_dma_last_push, t_dma_done, t_exit)
    };
    report = {report, $sformatf("%0d DMA words from the interrupt to the section", dma_words)};
    dma_first = t_hirq >= 0 && t_dma_push >= 0 && t_dma_push < t_hirq;
    dma_through = t_crit >= 0 && t_dma_done > t_crit && dma_words > 0;
    grpt.check(dma_first, {"the DMA did not start before the helper interrupt: ", report});
    grpt.check(dma_through, {"the DMA did not write through the entry: ", report});
    $display("%s", report);
    grpt.check(h_parked, $sformatf(
               "core %0d was not parked at the barrier when its helper interrupt came", h));
    grpt.check(t_h_wake >= 0 && t_h_wake < t_crit, $sformatf(
               "core %0d's barrier wait answered at cycle %0d, section at %0d", h, t_h_wake,
               t_crit));
    grpt.check(t_other_left < 0, $sformatf(
               "core %0d left the barrier at cycle %0d, before the exit at %0d", other_left,
               t_other_left, t_exit));
    check_buffers();
  endtask

  // Every waiting core's 64-byte buffer, read back through the slave port once its DMA has
  // ended: the pattern the host put into fabric memory for it.
  task check_buffers();
    for (int unsigned c = 0; c < n; c++) begin
      if (c == main_core) continue;
      for (int unsigned w = 0; w < 16; w++) begin
        logic [31:0] value;
        logic [ 1:0] resp;
        env.host.read32(cfg.slv_spm(buf_addr[c] + 32'(4 * w)), value, resp);
        grpt.check(resp === 2'b00 && value === pattern(c, w), $sformatf(
                   "core %0d's buffer word %0d at %h: %h (response %0d), the DMA's source %h", c,
                   w, buf_addr[c] + 32'(4 * w), value, resp, pattern(c, w)));
      end
    end
  endtask

  virtual task body();
    longint        back;
    logic   [31:0] value;
    bit            all_done;
    string         kind_name;
    string         barrier_name;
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
      forever begin
        @(posedge inj.clk_core_i);
        #0.3;
        if (!env.in_reset && env.ctrl.rst_n === 1'b1) count_accesses();
      end
    join_none
    // the programs' flag words start at 0 (the scratchpad's initial state is undefined); the
    // cores write the first six, and without a Spike trace the host scoreboard's model cannot
    // know what they write: it forgets those once the host's zeros are in
    for (int unsigned c = 0; c < n; c++) begin
      for (int unsigned w = 0; w < 7; w++) begin
        logic [1:0] resp;
        env.host.write32(cfg.slv_spm(cfg.spm_own(c) + SlWords + 32'(4 * w)), 32'h0, resp);
        grpt.check(resp === 2'b00, $sformatf("flag word %0d of core %0d: %0d", w, c, resp));
      end
    end
    repeat (2) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < n; c++) begin
      int flags;
      flags = env.host_sb.spm_offset(cfg.spm_own(c) + SlWords);
      for (int unsigned b = 0; b < 6 * 4; b++) begin
        dl_cluster_model_spm_forget(env.host_sb.model, flags + int'(b));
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
    // the requirements measure the mode-switch targets at flow-offload
    if (triple && cfg.cfg == dl_pkg::dl_cfg_preset(0)) begin
      grpt.check(t_crit - t_enter <= EntryTarget, $sformatf(
                 "independent to triple took %0d cycles", t_crit - t_enter));
      grpt.check(back <= BackTarget, $sformatf("back to independent took %0d cycles", back));
    end else if (triple) begin
      $display("mode switch: targets apply at flow-offload only; figures not checked");
    end
    if (barrier) check_dma();
    // the group split: no core in a group, slot 0's pair and triple independent and IDLE
    hmr_expect("GROUP_STATUS at the end", HmrGroupStatus, 32'h0);
    hmr_expect("PAIR_MODE[0] at the end", HmrPairMode0, 32'h0);
    hmr_expect("TRIPLE_MODE[0] at the end", HmrTripleMode0, 32'h0);
    hmr_expect("SPLIT_STATUS at the end", HmrSplitStatus, 32'h0);
    if (env.fault_allowed == '0) hmr_expect("FAULT_STATUS at the end", HmrFaultStatus, 32'h0);
    for (int unsigned c = 0; c < n; c++) begin
      hmr_expect($sformatf("SP[%0d] at the end", c), HmrSp0 + 12'(4 * c), 32'h0);
    end
    finish();
  endtask
endclass
