// top_test_rec_defer_exit: a split-lock exit of a triple under POLICY.DEFER_TRIPLE = 1 while a
// member is outvoted (redundancy unit document, Split-lock, Exit: no member leaves the group
// unsynchronized; rapid recovery document, Outvoted member). The mission-critical section of
// top_test_split_lock (+sl_kind=triple, sl_triple program set) with the recovery page's
// POLICY.DEFER_TRIPLE written 1 before the cores start; in the cycle after the main core's
// first commit in the critical section, one next-PC bit of a member's output bundle is upset
// for one cycle: +rec_outvote=1 or 2 a helper (held alone by the recovery unit until the exit,
// which clears it with the other helpers; it then boots and reloads its own saved frame),
// +rec_outvote=0 the main core (re-synchronized at once whatever the policy: a sequence clears
// every member within 40 cycles of the upset, and the main core is held alone only while the
// majority is quiesced for the check, at most 8 cycles: cycles 1 .. 6 after the trigger and the
// deferral's two). Checks: those of top_test_split_lock (every core's exit value: the critical
// section's sum, every kept register of each helper's thread; the mode register, SPLIT_STATUS
// and every SP register at the end; the mode-switch figures), and for the main core's case the
// sequence's clear and the main core held alone no longer than the check.
class top_test_rec_defer_exit extends top_test_split_lock;
  localparam logic [11:0] RecPolicy = 12'h008;

  int unsigned outvote;
  bit          upset_done;
  int unsigned alone_cycles;
  bit          seq_clear;

  function new(top_cfg cfg);
    super.new(cfg);
    outvote = 1;
    void'($value$plusargs("rec_outvote=%d", outvote));
    upset_done   = 1'b0;
    alone_cycles = 0;
    seq_clear    = 1'b0;
  endfunction

  // The upset in the critical section and, for the main core, the 40 cycles after it.
  task upset_in_section();
    longint      cyc;
    int unsigned c;
    wait (t_crit >= 0);
    c = triple_member(0, outvote);
    upset_next_pc(c, cyc);
    upset_done = 1'b1;
    $display("[cycle %0d] member %0d (core %0d) of triple 0 upset in the critical section", cyc,
             outvote, c);
    for (int unsigned i = 0; i < 40; i++) begin
      @(posedge env.ctrl.clk_core_i);
      #0.3;
      if (inj.core_hold[0] === 1'b1 && (inj.core_hold[triple_member(0, 1)] !== 1'b1 ||
                                          inj.core_hold[triple_member(0, 2)] !== 1'b1)) begin
        alone_cycles++;
      end
      if (inj.core_clear[0] === 1'b1 && inj.core_clear[triple_member(0, 1)] === 1'b1 &&
          inj.core_clear[triple_member(0, 2)] === 1'b1) begin
        seq_clear = 1'b1;
      end
    end
    if (outvote == 0) begin
      grpt.check(alone_cycles <= 8, $sformatf(
                 "the outvoted main core was held alone in %0d cycles", alone_cycles));
      grpt.check(seq_clear,
                 "no sequence cleared the triple within 40 cycles of the main core's upset");
    end
    grpt.check(t_exit < 0 || t_exit > cyc, "the upset came after the exit");
  endtask

  virtual task body();
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(dl_pkg::PageRecovery, RecPolicy), 32'h1, resp);
    grpt.check(resp === 2'b00, $sformatf("POLICY write: response %0d", resp));
    env.fault_allowed = '1;
    fork
      upset_in_section();
    join_none
    super.body();
  endtask
endclass
