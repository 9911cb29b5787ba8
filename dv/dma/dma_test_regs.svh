// dma_test_regs: the register page and the channel states, directed (DMA document, Registers;
// Channel states and completion): INFO; reset values (CH_CTRL, CH_STATUS, CH_DONE_HEAD, the
// staging registers, write-only registers reading 0); err at every unused offset and absent
// channel block; staging registers per requester; refused pushes (ROW_BYTES 0, ROWS 0, FIFO
// full, no credit) with PUSH_REFUSED and CLEAR_FLAGS; a READ_ERROR that stops the channel with
// queued descriptors kept until RESTART; the credits (eight descriptors held by unread entries);
// abort in the stopped state (every queued descriptor ABORTED) and abort under traffic; a push
// while ABORTING refused; the host interrupt from IRQ_DONE_EN and IRQ_ERR_EN. Every
// descriptor's data and entry go through the model as in the random tests.
class dma_test_regs extends dma_test;
  dma_env      env;
  logic [3:0]  src;
  int unsigned checks_done;

  function new(string name);
    super.new(name);
  endfunction

  task expect_err(logic [11:0] offset);
    logic [31:0] v;
    bit          err;
    env.regs.rd(src, offset, v, err);
    env.rpt.check(err, $sformatf("read of unused offset %h answered without err", offset));
    env.regs.wr(src, offset, 32'hA5A5_5A5A, err);
    env.rpt.check(err, $sformatf("write to unused offset %h answered without err", offset));
  endtask

  task expect_reg(logic [3:0] who, logic [11:0] offset, logic [31:0] want, logic [31:0] mask,
                  string name);
    logic [31:0] v;
    env.regs.rd_ok(who, offset, v);
    env.rpt.check((v & mask) == (want & mask),
                  $sformatf("%s (offset %h, requester %0d) reads %h, expected %h (mask %h)", name,
                            offset, who, v, want, mask));
    checks_done++;
  endtask

  function dma_desc small_desc(int unsigned ch);
    dma_desc d;
    d = null;
    while (d == null) begin
      d = env.gen_desc(ch);
    end
    return d;
  endfunction

  // Stages and pushes d; the model learns it when the push is expected to be accepted.
  task push_expect(dma_desc d, bit accept, string what);
    bit err;
    d.tag = env.next_tag++;
    env.regs.stage(src, d);
    if (accept) begin
      d.number = env.model.push(d.ch, d);
      env.inflight[d.ch].push_back(d);
    end
    env.regs.push(src, d, err);
    env.rpt.check(err == !accept, $sformatf("%s: push answered err %0d, expected %0d (%s)", what,
                                            err, !accept, d.sprint()));
    if (accept && !err) begin
      env.pushed++;
      env.count(d);
    end
    if (accept && err) begin
      env.model.drop_last(d.ch);
      void'(env.inflight[d.ch].pop_back());
    end
    if (!accept) env.free_slot(d);
  endtask

  task wait_status(int unsigned ch, string what, int unsigned limit,
                   output dma_regs::ch_status_t st, input bit stopped = 0, input int done = -1,
                   input bit idle = 0);
    int unsigned waited;
    waited = 0;
    forever begin
      env.regs.status(src, ch, st);
      if ((!stopped || st.stopped) && ((done < 0) || (st.done_count == done)) &&
          (!idle || (!st.active && !st.aborting && st.queued == 0))) break;
      waited++;
      if (waited > limit) begin
        env.rpt.error($sformatf("%s: CH_STATUS %p not reached", what, st));
        break;
      end
      env.wait_cycles(10);
    end
  endtask

  // Waits until the channel has its descriptor active.
  task wait_active(int unsigned ch);
    dma_regs::ch_status_t st;
    for (int i = 0; i < 100; i++) begin
      env.regs.status(src, ch, st);
      if (st.active) return;
    end
    env.rpt.error($sformatf("channel %0d: descriptor not active: %p", ch, st));
  endtask

  task take_all(int unsigned ch, int unsigned n, string what);
    int unsigned got;
    int unsigned tries;
    got   = 0;
    tries = 0;
    while ((got < n) && (tries < 4000)) begin
      bit took;
      env.poll(ch, took);
      if (took) got++;
      else env.wait_cycles(5);
      tries++;
    end
    env.rpt.check(got == n, $sformatf("%s: %0d of %0d completion entries", what, got, n));
  endtask

  virtual task body(dma_env env);
    dl_pkg::dl_cfg_t      c;
    dma_regs::ch_status_t st;
    logic [31:0]          v;
    logic [31:0]          info;
    bit                   err;
    dma_desc              d;
    dma_desc              bad;
    this.env = env;
    c   = env.cfg.cfg;
    src = env.setup_src();
    env.auto_restart = 1'b0;
    env.irq_changing = 1'b1;
    // reset values, before the setup writes CH_CTRL
    env.in_reset = 1'b1;
    @(negedge env.ctrl.clk_i);
    env.ctrl.rst_n = 1'b0;
    env.wait_cycles(3);
    @(negedge env.ctrl.clk_i);
    env.ctrl.rst_n = 1'b1;
    env.wait_cycles(3);
    env.in_reset = 1'b0;
    info = 32'(c.DmaChannels) | (32'(c.DmaBursts) << 4) | (32'(c.DmaWordPorts) << 8) |
           (32'(dma_regs::DescDepth) << 12) | (32'(dma_regs::DoneDepth) << 16) |
           (32'($clog2(c.MstDataBits / 8)) << 20);
    expect_reg(src, dma_regs::RegInfo, info, 32'h00FF_FFFF, "INFO");
    for (int unsigned ch = 0; ch < c.DmaChannels; ch++) begin
      expect_reg(src, dma_regs::ch_reg(ch, dma_regs::ChCtrl), 32'h1, 32'hFFFF_FFFF, "CH_CTRL");
      expect_reg(src, dma_regs::ch_reg(ch, dma_regs::ChStatus), 32'h0004_0000, 32'hFFFF_FFFF,
                 "CH_STATUS");
      expect_reg(src, dma_regs::ch_reg(ch, dma_regs::ChDoneHead), 0, 32'hFFFF_FFFF,
                 "CH_DONE_HEAD");
      expect_reg(src, dma_regs::ch_reg(ch, dma_regs::ChPush), 0, 32'hFFFF_FFFF, "CH_PUSH");
      expect_reg(src, dma_regs::ch_reg(ch, dma_regs::ChCmd), 0, 32'hFFFF_FFFF, "CH_CMD");
      expect_reg(src, dma_regs::ch_reg(ch, dma_regs::ChDonePop), 0, 32'hFFFF_FFFF,
                 "CH_DONE_POP");
      expect_err(dma_regs::ch_reg(ch, 12'h018));
      expect_err(dma_regs::ch_reg(ch, 12'h01C));
    end
    for (int r = 0; r < 6; r++) begin
      expect_reg(src, dma_regs::RegSrc + 12'(4 * r), 0, 32'hFFFF_FFFF, "staging reset");
    end
    expect_err(12'h004);
    expect_err(12'h008);
    expect_err(12'h00C);
    expect_err(12'h028);
    expect_err(12'h0FC);
    if (c.DmaChannels < 4) expect_err(dma_regs::ch_reg(c.DmaChannels, 12'h000));
    expect_err(dma_regs::ch_reg(4, 12'h00C));
    expect_err(12'hFFC);
    env.regs.setup(src);
    for (int unsigned ch = 0; ch < c.DmaChannels; ch++) begin
      expect_reg(src, dma_regs::ch_reg(ch, dma_regs::ChCtrl), 32'(env.regs.ch_class[ch]), 32'h303,
                 "CH_CTRL after setup");
    end
    // writes to read-only registers are ignored (no err, value kept)
    begin
      logic [11:0] ro[3] = '{dma_regs::RegInfo, dma_regs::ch_reg(0, dma_regs::ChStatus),
                             dma_regs::ch_reg(0, dma_regs::ChDoneHead)};
      logic [31:0] ro_value[3];
      foreach (ro[i]) env.regs.rd_ok(src, ro[i], ro_value[i]);
      foreach (ro[i]) env.regs.wr_ok(src, ro[i], $urandom);
      foreach (ro[i]) expect_reg(src, ro[i], ro_value[i], 32'hFFFF_FFFF, "read-only after a write");
    end
    // byte enables: staging registers take the enabled bytes; CH_PUSH and CH_CMD without be[0]
    // are ignored
    begin
      logic [31:0] v0;
      logic [31:0] v1;
      v0 = $urandom;
      v1 = $urandom;
      env.regs.wr_ok(src, dma_regs::RegSrcStride, v0);
      env.reg_drv.be = 4'b0101;
      env.regs.wr_ok(src, dma_regs::RegSrcStride, v1);
      env.reg_drv.be = 4'hF;
      expect_reg(src, dma_regs::RegSrcStride, {v0[31:24], v1[23:16], v0[15:8], v1[7:0]},
                 32'hFFFF_FFFF, "SRC_STRIDE after a write with be 0101");
      d = small_desc(0);
      env.regs.stage(src, d);
      env.reg_drv.be = 4'b1110;
      env.regs.wr(src, dma_regs::ch_reg(0, dma_regs::ChPush), 32'hFFFF_FFFF, err);
      env.regs.wr(src, dma_regs::ch_reg(0, dma_regs::ChCmd), 32'hFFFF_FFFF, err);
      env.reg_drv.be = 4'hF;
      env.wait_cycles(20);
      expect_reg(src, dma_regs::ch_reg(0, dma_regs::ChStatus), 32'h0004_0000, 32'hFFFF_FFFF,
                 "CH_STATUS after CH_PUSH and CH_CMD without be[0]");
      env.free_slot(d);
    end
    // staging registers per requester: the debug module's and the slave path's
    begin
      logic [3:0]  a;
      logic [3:0]  b;
      logic [31:0] mask[6] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h00FF_FFFF, 32'h0000_FFFF,
                               32'hFFFF_FFFF, 32'hFFFF_FFFF};
      logic [31:0] va[6];
      logic [31:0] vb[6];
      a = 4'(c.NumCores + 2);
      b = 4'(0);
      for (int r = 0; r < 6; r++) begin
        va[r] = $urandom;
        vb[r] = $urandom;
        env.regs.wr_ok(a, dma_regs::RegSrc + 12'(4 * r), va[r]);
        env.regs.wr_ok(b, dma_regs::RegSrc + 12'(4 * r), vb[r]);
      end
      for (int r = 0; r < 6; r++) begin
        expect_reg(a, dma_regs::RegSrc + 12'(4 * r), va[r], mask[r], "staging of requester a");
        expect_reg(b, dma_regs::RegSrc + 12'(4 * r), vb[r], mask[r], "staging of requester b");
      end
    end
    // refused pushes: ROW_BYTES 0 and ROWS 0
    d     = small_desc(0);
    d.len = 0;
    push_expect(d, 1'b0, "ROW_BYTES 0");
    env.regs.status(src, 0, st);
    env.rpt.check(st.push_refused, "PUSH_REFUSED not set by a refused push");
    env.regs.cmd(src, 0, dma_regs::CmdClearFlags);
    env.regs.status(src, 0, st);
    env.rpt.check(!st.push_refused, "PUSH_REFUSED not cleared by CLEAR_FLAGS");
    d      = small_desc(0);
    d.rows = 0;
    push_expect(d, 1'b0, "ROWS 0");
    env.regs.cmd(src, 0, dma_regs::CmdClearFlags);
    // a READ_ERROR (row 0 in a hole) stops the channel; queued descriptors wait for RESTART
    bad     = small_desc(0);
    bad.src = 32'h0000_4000;
    push_expect(bad, 1'b1, "illegal source");
    wait_status(0, "stopped after READ_ERROR", 400, st, 1'b1, 1);
    env.rpt.check(st.error && st.stopped && !st.active,
                  $sformatf("after READ_ERROR: CH_STATUS %p", st));
    for (int i = 0; i < 4; i++) push_expect(small_desc(0), 1'b1, "queued behind a stop");
    env.regs.status(src, 0, st);
    env.rpt.check(st.queued == 4 && st.credits == 0,
                  $sformatf("four queued behind a stop: CH_STATUS %p", st));
    push_expect(small_desc(0), 1'b0, "descriptor FIFO full");
    env.regs.status(src, 0, st);
    env.rpt.check(st.push_refused, "PUSH_REFUSED not set by a push to a full FIFO");
    take_all(0, 1, "READ_ERROR entry");
    env.regs.status(src, 0, st);
    env.rpt.check(st.stopped && st.queued == 4, $sformatf("after taking the entry: %p", st));
    env.regs.cmd(src, 0, dma_regs::CmdRestart);
    take_all(0, 4, "queued descriptors after RESTART");
    env.regs.status(src, 0, st);
    env.rpt.check(st.error, "ERROR not sticky");
    env.regs.cmd(src, 0, dma_regs::CmdClearFlags);
    env.regs.status(src, 0, st);
    env.rpt.check(!st.error && !st.push_refused, $sformatf("after CLEAR_FLAGS: %p", st));
    // credits: eight entries unread hold every credit
    begin
      int unsigned n;
      n = 0;
      while (n < dma_regs::DoneDepth) begin
        env.regs.status(src, 0, st);
        if (st.credits > 0) begin
          push_expect(small_desc(0), 1'b1, "credit");
          n++;
        end else begin
          env.wait_cycles(20);
        end
      end
      wait_status(0, "eight entries waiting", 2000, st, 1'b0, 8);
      env.rpt.check(st.credits == 0, $sformatf("eight entries waiting: %p", st));
      push_expect(small_desc(0), 1'b0, "no credit");
      take_all(0, 8, "eight entries");
      env.regs.status(src, 0, st);
      env.rpt.check(st.credits == dma_regs::DescDepth, $sformatf("credits back: %p", st));
      env.regs.cmd(src, 0, dma_regs::CmdClearFlags);
    end
    // abort in the stopped state: the error entry, then every queued descriptor ABORTED
    bad     = small_desc(0);
    bad.dst = dl_pkg::PeriphBase + 32'h100;
    push_expect(bad, 1'b1, "illegal destination");
    wait_status(0, "stopped after WRITE_ERROR", 400, st, 1'b1, 1);
    for (int i = 0; i < 3; i++) push_expect(small_desc(0), 1'b1, "queued before an abort");
    env.abort(0);
    take_all(0, 4, "entries of the abort in the stopped state");
    wait_status(0, "idle after the abort", 400, st, 1'b0, 0, 1'b1);
    env.rpt.check(env.status_count[dma_regs::StatusAborted] == 3,
                  $sformatf("%0d ABORTED entries, expected 3",
                            env.status_count[dma_regs::StatusAborted]));
    env.regs.cmd(src, 0, dma_regs::CmdClearFlags);
    // abort under traffic on every channel
    for (int unsigned ch = 0; ch < c.DmaChannels; ch++) begin
      for (int i = 0; i < 3; i++) push_expect(small_desc(ch), 1'b1, "traffic before an abort");
    end
    env.wait_cycles($urandom_range(40, 5));
    for (int unsigned ch = 0; ch < c.DmaChannels; ch++) env.abort(ch);
    for (int unsigned ch = 0; ch < c.DmaChannels; ch++) begin
      take_all(ch, 3, "entries of an abort under traffic");
      wait_status(ch, "idle after an abort under traffic", 400, st, 1'b0, 0, 1'b1);
      push_expect(small_desc(ch), 1'b1, "push after the abort");
      take_all(ch, 1, "descriptor after the abort");
    end
    // a push while ABORTING is refused: a long fabric-to-fabric descriptor in flight, the next
    // one staged, ABORT, then the push at once (the drain waits for the bursts in flight)
    begin
      dma_desc     big;
      dma_desc     next;
      int          slot;
      slot = env.alloc_fab_slot();
      big            = new();
      big.ch         = 0;
      big.src        = dma_env::FabSrc + 32'h1_0003;
      big.dst        = dma_env::FabDst + slot * dma_env::FabSlotBytes + 32'h5;
      big.len        = dma_env::FabSlotBytes - 16;
      big.rows       = 1;
      big.slot       = slot;
      env.fab_slot_busy[slot] = 1'b1;
      push_expect(big, 1'b1, "long descriptor before an abort");
      wait_active(0);
      next = small_desc(0);
      next.tag = env.next_tag++;
      env.regs.stage(src, next);
      env.abort(0);
      env.regs.status(src, 0, st);
      env.rpt.check(st.aborting, $sformatf("no ABORTING right after the abort: %p", st));
      if (st.aborting) begin
        env.regs.push(src, next, err);
        env.rpt.check(err, "push accepted while ABORTING");
        env.regs.status(src, 0, st);
        env.rpt.check(st.push_refused, $sformatf("push while ABORTING: %p", st));
      end
      env.free_slot(next);
      take_all(0, 1, "entry of the aborted long descriptor");
      wait_status(0, "idle after the abort of the long descriptor", 400, st, 1'b0, 0, 1'b1);
      env.regs.cmd(src, 0, dma_regs::CmdClearFlags);
    end
    // host interrupt: IRQ_DONE_EN while an entry waits; IRQ_ERR_EN while ERROR
    env.regs.irq_done_en[0] = 1'b1;
    env.regs.setup(src);
    env.wait_cycles(4);
    env.rpt.check(env.ctrl.irq_host === 1'b0, "irq_host_o high with no entry waiting");
    push_expect(small_desc(0), 1'b1, "interrupt on completion");
    wait_status(0, "one entry for the interrupt", 400, st, 1'b0, 1);
    env.wait_cycles(3);
    env.rpt.check(env.ctrl.irq_host === 1'b1, "irq_host_o low with IRQ_DONE_EN and an entry");
    take_all(0, 1, "interrupt entry");
    env.wait_cycles(3);
    env.rpt.check(env.ctrl.irq_host === 1'b0, "irq_host_o high after the entry was taken");
    env.regs.irq_done_en[0] = 1'b0;
    env.regs.irq_err_en[0]  = 1'b1;
    env.regs.setup(src);
    bad     = small_desc(0);
    bad.src = 32'h0000_4000;
    push_expect(bad, 1'b1, "error interrupt");
    wait_status(0, "stopped for the error interrupt", 400, st, 1'b1, 1);
    take_all(0, 1, "error interrupt entry");
    env.wait_cycles(3);
    env.rpt.check(env.ctrl.irq_host === 1'b1, "irq_host_o low with IRQ_ERR_EN and ERROR");
    env.regs.cmd(src, 0, dma_regs::CmdClearFlags | dma_regs::CmdRestart);
    env.wait_cycles(3);
    env.rpt.check(env.ctrl.irq_host === 1'b0, "irq_host_o high after CLEAR_FLAGS");
    env.regs.irq_err_en[0] = 1'b0;
    env.regs.setup(src);
  endtask

  virtual function void check(dma_env env);
    super.check(env);
    env.rpt.check(env.regs.refused >= 4, $sformatf("%0d refused pushes", env.regs.refused));
    env.rpt.check(env.regions >= 3, $sformatf("%0d REGION entries", env.regions));
  endfunction
endclass
