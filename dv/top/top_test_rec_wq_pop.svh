// top_test_rec_wq_pop: a fault arrives while a queue pop is outstanding (requirements, corner
// cases). Every pair (+rec_kind=pair) or triple (+rec_kind=triple) runs top_rec_wqpop.S: its main
// core pops WQ_POPS descriptors with blocking pops from work queue k (group slot k; QCFG[k]
// enabled with the affinity of core k only), which the host pushes through the slave port's
// push page one at a time, a random 300 .. 900 cycles apart, so that most pops park. +rec_upsets
// times, in a cycle where a group's main slot has had its register-bus access (the pop) parked
// for at least 20 cycles, a helper's output bundle is upset for one cycle (one next-PC bit): the
// recovery drains the group by withdrawing the parked pop (the work-queue document, Blocking
// reads: answered with the retry value, nothing dequeued), logs that answer, rolls back and
// answers the re-executed pop from the replay log; the program sees the retry value and pops
// again. Checks: those of top_test_recovery (recovery controller model and tracker, Spike's
// trace of the reference build outside the pop routine, the memory image, accesses sent once,
// the fault log, the recovery page) and, per queue, QPOPPED equal to the pushes and QSTATUS
// empty: every descriptor reached its core exactly once and in order (the stored words are
// compared with the reference build's, which stores what the host pushed).
class top_test_rec_wq_pop extends top_test_recovery;
  localparam int unsigned Pops = 6;
  localparam logic [11:0] WqQcfg0 = 12'h100;
  localparam logic [11:0] WqQstatus0 = 12'h108;
  localparam logic [11:0] WqQpopped0 = 12'h110;

  int unsigned pushes_done;

  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  task wq_write(logic [11:0] offset, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(dl_pkg::PageWq, offset), value, resp);
    grpt.check(resp === 2'b00, $sformatf("PageWq +%h write: response %0d", offset, resp));
  endtask

  task wq_expect(string name, logic [11:0] offset, logic [31:0] want, logic [31:0] mask);
    logic [31:0] value;
    logic [ 1:0] resp;
    env.host.read32(cfg.slv_reg(dl_pkg::PageWq, offset), value, resp);
    grpt.check(resp === 2'b00 && (value & mask) === (want & mask), $sformatf(
               "%s reads %h (response %0d), expected %h", name, value, resp, want));
  endtask

  // The i-th descriptor for the main core c (top_rec_wqpop.S).
  task push_all(int unsigned k);
    int unsigned c;
    c = member(k, 0);
    for (int unsigned i = 0; i < Pops; i++) begin
      logic [63:0] d;
      logic [ 1:0] resp;
      bit          aborted;
      repeat ($urandom_range(900, 300)) @(posedge env.ctrl.clk_core_i);
      d[31:0]  = 32'hA000_0000 + (32'(c) << 16) + 32'(i);
      d[63:32] = 32'hD000_0000 + (32'(c) << 16) + 32'(i);
      env.host.write(64'(dl_pkg::SlvPeriphOffset) + 64'({dl_pkg::PageWqPush, 12'(512 * k)}), 3, d,
                     resp, aborted);
      grpt.check(resp === 2'b00 && !aborted, $sformatf(
                 "push %0d into queue %0d: response %0d", i, k, resp));
    end
  endtask

  // An upset of group k once its pop has been parked for 20 cycles.
  task upset_parked(int unsigned k);
    int unsigned parked;
    int unsigned waited;
    longint      cyc;
    int unsigned rec_before;
    parked = 0;
    waited = 0;
    while (parked < 20 && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      waited++;
      parked = (acc_pending[member(k, 0)] > 0) ? parked + 1 : 0;
    end
    if (parked < 20) begin
      grpt.error($sformatf("group %0d: no parked pop to upset", k));
      return;
    end
    rec_before = rtrack[k].recoveries;
    mark_upset(k, triples, env.ctrl.cycle);
    upset_next_pc(member(k, 1), cyc);
    done_upsets++;
    $display("[cycle %0d] upset of group %0d with its pop parked", cyc, k);
    waited = 0;
    while (rtrack[k].recoveries == rec_before && waited < 3000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(rtrack[k].recoveries > rec_before, $sformatf(
               "group %0d: no recovery after the upset with a parked pop", k));
  endtask

  virtual task body();
    fork
      model_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    for (int unsigned c = 0; c < n; c++) begin
      env.skip_range(c, env.prog_symbol(main_of[c], "tb_wq_pop"), env.prog_symbol(
                     main_of[c], "tb_wq_pop_end"));
    end
    set_modes();
    for (int unsigned k = 0; k < num_groups(); k++) begin
      wq_write(WqQcfg0 + 12'(32 * k), 32'h1 | (32'h1 << 4) | (32'h1 << 8) | (32'(1 << member(k, 0
               )) << 16));
    end
    env.boot();
    pushes_done = 0;
    for (int unsigned k = 0; k < num_groups(); k++) begin
      automatic int unsigned kk = k;
      fork
        begin
          push_all(kk);
          pushes_done++;
        end
      join_none
    end
    for (int unsigned i = 0; i < upsets; i++) upset_parked(i % num_groups());
    wait (pushes_done == num_groups());
    wait_ends();
    end_run();
    for (int unsigned k = 0; k < num_groups(); k++) begin
      wq_expect($sformatf("QPOPPED[%0d]", k), WqQpopped0 + 12'(32 * k), 32'(Pops), 32'hffff_ffff);
      wq_expect($sformatf("QSTATUS[%0d] occupancy", k), WqQstatus0 + 12'(32 * k), 32'h0,
                32'h0000_ffff);
    end
    $display("work-queue pops: %0d upsets with a parked pop", done_upsets);
    check_recovery_regs();
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
