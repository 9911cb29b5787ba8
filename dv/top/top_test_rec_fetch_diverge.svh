// top_test_rec_fetch_diverge: grouped fetches diverge on a shared L1 miss (requirements, corner
// cases). The group and the program set of top_test_shared_miss (triple 0 at flow-offload, pair
// 0 at board-mgmt, beside independent cores, all running top_shared_miss.S from cold caches with
// a long memory latency and backpressure). In a cycle where the group's main slot requests a
// fetch in the shared code while a refill of the L1 is outstanding, a helper's fetch address is
// inverted in one bit (5 .. 9: another line) for one cycle in which it presents a fetch: the
// members' fetch streams diverge. The boundary model checks that no fetch of that cycle leaves a
// pair (a triple's main slot carries the majority), the recovery controller model and the
// tracker check the recovery (hold, drain, clear with the forced fetch kill, restore to Spike's
// state, release) and the members' commits are compared again from the rollback record. The
// checks of top_test_shared_miss stand: no helper slot requests the L1, a refill shared by the
// main slot and an independent slot, every program's commits and memory as Spike's runs leave
// them; the log holds the mismatch event and nothing else but the recovery's own.
class top_test_rec_fetch_diverge extends top_test_shared_miss;
  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  function bit refill_open();
    foreach (open_refills[id]) if (open_refills[id].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  virtual task body();
    dl_hmr_pkg::core_out_t        mask;
    logic                  [31:0] lo;
    longint                       cyc;
    int unsigned                  waited;
    bit                           is_triple;
    int unsigned                  h;
    fork
      model_run();
      merge_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    is_triple = triple_on[0];
    h         = is_triple ? triple_member(0, 1 + $urandom_range(1, 0)) : pair_member(0, 1);
    lo        = env.prog_symbol(0, "tb_shared_code");
    set_modes();
    env.boot();
    waited = 0;
    while (!(inj.slot_out[0].fetch_req_valid === 1'b1 && refill_open() &&
             inj.slot_out[0].fetch_req.addr >= lo && inj.slot_out[0].fetch_req.addr < lo + 32'h220)
           && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      #0.4;
      waited++;
    end
    grpt.check(waited < 20000, "the main slot never fetched shared code under a refill");
    mask = '0;
    mask.fetch_req.addr[$urandom_range(9, 5)] = 1'b1;
    mark_upset(0, is_triple, env.ctrl.cycle);
    upset_bundle(h, mask, 1'b0, cyc, 1'b1);
    $display("[cycle %0d] fetch address of core %0d diverged (refill open: %0d)", cyc, h,
             refill_open());
    waited = 0;
    while (rtrack[0].recoveries == 0 && waited < 3000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(rtrack[0].recoveries == 1, $sformatf(
               "%0d recoveries after the fetch divergence", rtrack[0].recoveries));
    wait_ends();
    end_run();
    grpt.check(
      events.size() >= 1 && events[0].code == (is_triple ? CodeTriple : CodeDual), $sformatf(
      "first fault event code %0d, expected %0d", events[0].code, is_triple ? CodeTriple : CodeDual
      ));
    foreach (events[i]) begin
      if (i > 0) begin
        grpt.check(events[i].slack > 0, $sformatf(
                   "fault event %0d (code %0d) beyond the recovery's own", i, events[i].code));
      end
    end
    if (rtrack[0].latency.size() > 0) begin
      $display("fetch divergence: recovery to the first fetch %0d cycles", rtrack[0].latency[0]);
    end
    check_log(events);
    $display("%s", $sformatf({"shared miss: %0d refills, %0d shared by two or more slots, ",
                              "%0d by the main slot and an independent slot"}, refills,
                               shared_refills, group_indep_refills));
    grpt.check(refills > 0, "no refill seen on the L1's burst port");
    grpt.check(group_indep_refills > 0,
               "no refill shared by the group's main slot and an independent slot");
    clear_faults();
    finish();
  endtask
endclass
