// top_test_upset_pair: every pair in dual mode; in one pair (pair 1 at flow-offload, pair 0 at
// board-mgmt) the helper's output bundle is inverted for one cycle in which the pair presents a
// data request, a quarter into the program plus a seeded random part: in one bit of the backup
// report's next PC (+upset_field=full: the request fields agree, so the request leaves and
// must be cancelled) or of the data request address (+upset_field=req: no data request may
// leave). In that cycle nothing of the pair leaves (checked on the main slot's L0 and data
// router inputs and on what the router passes on); FaultDualMismatch with the main core and
// group slot is logged, FAULT_OUT/FAULT_CODE, the fault output and code and the host interrupt
// (enabled) follow. The pair is held from the next cycle and recovers by rollback (rapid
// recovery unit: the recovery controller model and the tracker check hold, drain, clear,
// restore to Spike's state at the rollback point and release); its cores commit nothing while
// held. After the release HELD is clear, the pair runs its program to Spike's result like every
// other group, and the memory image is that of the fault-free run.
class top_test_upset_pair extends top_group_base;
  int unsigned k;
  string       field;

  function new(top_cfg cfg);
    super.new(cfg);
    for (int unsigned p = 0; p < num_pairs; p++) pair_on[p] = 1'b1;
    k     = (num_pairs > 1) ? 1 : 0;
    field = "full";
    void'($value$plusargs("upset_field=%s", field));
    update_groups();
    follow_mains();
  endfunction

  virtual task body();
    dl_hmr_pkg::core_out_t mask;
    longint                t_up;
    int unsigned           main;
    int unsigned           help;
    int unsigned           total;
    fork
      model_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    set_modes();
    env.boot();
    main  = pair_member(k, 0);
    help  = pair_member(k, 1);
    total = env.mon[main].sb.expected.size();
    wait_retired(main, total / 4 + $urandom_range(total / 16));
    mask = '0;
    if (field == "req") mask.data_req.addr[$urandom_range(9, 2)] = 1'b1;
    else mask.backup.next_pc[$urandom_range(31, 1)] = 1'b1;
    mark_upset(k, 1'b0, env.ctrl.cycle);
    upset_bundle(help, mask, 1'b1, t_up);
    repeat (IrqLatency + 4) @(posedge env.ctrl.clk_core_i);
    check_fault_regs();
    grpt.check(env.ctrl.irq_host === 1'b1, "irq_host_o low after the pair mismatch");
    while (rtrack[k].recoveries == 0 && env.ctrl.cycle < t_up + 3000) begin
      @(posedge env.ctrl.clk_core_i);
    end
    grpt.check(rtrack[k].recoveries == 1,
               $sformatf("pair %0d: %0d recoveries after the mismatch", k, rtrack[k].recoveries));
    check_mode_regs("after the recovery");
    wait_ends();
    end_run();
    grpt.check(events.size() == 1, $sformatf("%0d fault events, expected 1", events.size()));
    if (events.size() == 1) begin
      grpt.check(events[0].code == CodeDual && events[0].core == main && events[0].group == k
                 && events[0].cycle == t_up,
                 $sformatf("event code %0d core %0d group %0d cycle %0d, expected %0d %0d %0d %0d",
                           events[0].code, events[0].core, events[0].group, events[0].cycle,
                           CodeDual, main, k, t_up));
    end
    // in the mismatch cycle the presented request left and was cancelled, whichever field
    // differed (the request too: the full check cancels it)
    grpt.check(ev_slot_valid[k] && ev_slot_cancel[k],
               $sformatf("mismatch cycle: data request valid %b cancel %b, expected 1 1",
                         ev_slot_valid[k], ev_slot_cancel[k]));
    grpt.check(!held[k], $sformatf("pair %0d still held in the model", k));
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
