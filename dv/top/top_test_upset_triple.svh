// top_test_upset_triple: every triple in triple mode; a single upset per triple (the single-fault
// case a triple corrects, one member differing at a time). In the last triple, a quarter into
// the program (plus a seeded random part), the main core's output bundle is inverted in one data
// request address bit (2 .. 9) and one write data bit for one cycle in which it presents a
// request. At flow-offload, triple 0 also takes a register-file upset half way: one bit (2 .. 8)
// of register s0 (x8, the program's scratchpad base) of its member 2, which differs once it is
// used. Each main slot carries the bitwise majority in every cycle; the outvoted member is
// flagged once: a FaultTripleOutvote event with that core and group slot, the OUTVOTED field,
// the log entries (code, core, group, MULTI, stamps), FAULT_OUT and FAULT_CODE, the group slot's
// fault output and code from the cycle after its event, the host interrupt (enabled) from the
// fourth cycle. Each outvote re-synchronizes the triple at once (policy DEFER_TRIPLE = 0): the
// recovery controller model and the tracker check the rollback, OUTVOTED is clear after the
// release; every triple runs on to Spike's result (every member's commits against Spike, from
// the rollback record after a recovery), the memory image and the shared word as Spike's runs
// leave them.
class top_test_upset_triple extends top_group_base;
  int unsigned k;

  function new(top_cfg cfg);
    super.new(cfg);
    for (int unsigned t = 0; t < num_triples; t++) triple_on[t] = 1'b1;
    k = num_triples - 1;
    update_groups();
    follow_mains();
  endfunction

  virtual task body();
    dl_hmr_pkg::core_out_t mask;
    longint                t_up[2];
    int unsigned           core_up[2];
    int unsigned           group_up[2];
    int unsigned           ups;
    int unsigned           main;
    int unsigned           total;
    fork
      model_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    set_modes();
    env.boot();
    main        = triple_member(k, 0);
    core_up[0]  = main;
    group_up[0] = k;
    ups         = 1;
    total       = env.mon[main].sb.expected.size();
    mask = '0;
    mask.data_req.addr[$urandom_range(9, 2)] = 1'b1;
    mask.data_req.wdata[$urandom_range(31, 0)] = 1'b1;
    wait_retired(main, total / 4 + $urandom_range(total / 16));
    mark_upset(k, 1'b1, env.ctrl.cycle);
    upset_bundle(core_up[0], mask, 1'b1, t_up[0]);
    repeat (IrqLatency + 2) @(posedge env.ctrl.clk_core_i);
    check_fault_regs();
    grpt.check(env.ctrl.irq_host === 1'b1, "irq_host_o low after the outvote");
    while (rtrack[k].recoveries == 0 && env.ctrl.cycle < t_up[0] + 3000) begin
      @(posedge env.ctrl.clk_core_i);
    end
    grpt.check(rtrack[k].recoveries == 1, $sformatf("triple %0d: %0d recoveries after the outvote",
                                                    k, rtrack[k].recoveries));
    // after the release: OUTVOTED cleared, the triple runs on
    hmr_expect("TRIPLE_MODE after the recovery", HmrTripleMode0 + 12'(4 * k), 32'h3);
    if (num_triples > 1) begin
      core_up[1]  = triple_member(0, 2);
      group_up[1] = 0;
      ups         = 2;
      wait_retired(triple_member(0, 0), total / 2 + $urandom_range(total / 16));
      mark_upset(0, 1'b1, env.ctrl.cycle);
      upset_regfile(core_up[1], 8, $urandom_range(8, 2), t_up[1]);
    end
    wait_ends();
    end_run();
    // the upsets, and nothing else, were flagged, each core once
    grpt.check(events.size() == ups, $sformatf("%0d fault events, expected %0d", events.size(),
                                               ups));
    for (int i = 0; i < ups && i < events.size(); i++) begin
      grpt.check(events[i].code == CodeTriple && events[i].core == core_up[i]
                 && events[i].group == group_up[i] && !events[i].multi
                 && ((i == 1) ? events[i].cycle > t_up[i] : events[i].cycle == t_up[i]),
                 $sformatf({"event %0d: code %0d core %0d group %0d cycle %0d, expected ",
                            "%0d %0d %0d %0d"}, i, events[i].code, events[i].core,
                           events[i].group, events[i].cycle, CodeTriple, core_up[i],
                           group_up[i], t_up[i]));
    end
    for (int unsigned t = 0; t < num_triples; t++) begin
      grpt.check(outvoted[t] == 3'b000, $sformatf("triple %0d outvoted %b after its recovery", t,
                                                  outvoted[t]));
      grpt.check(rtrack[t].recoveries == ((t == k || (ups > 1 && t == group_up[1])) ? 1 : 0),
                 $sformatf("triple %0d: %0d recoveries", t, rtrack[t].recoveries));
    end
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
