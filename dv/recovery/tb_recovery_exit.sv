// tb_recovery_exit: directed test of the split-lock exit where it meets the rapid recovery unit
// (dl_hmr_splitlock alone, group slot 0, its triple), written from the redundancy unit document
// (Mode requests, case 10; Split-lock, Exit) and the rapid recovery unit document (Outvoted
// member). The bench drives the accepted mode requests, the started flags, the late mismatch
// input and the recovery unit's busy and release as the recovery unit would answer; an exit
// is seen at the state machine's outputs: the helpers' clear in the cycle the exit is applied,
// the mode independent from the next cycle.
// Sequences: (1) an exit in a cycle without a mismatch is applied at once; (2) an exit in a
// mismatch cycle after which no sequence starts (an outvoted helper with DEFER_TRIPLE = 1) waits
// in EXIT and is applied in the next cycle; (3) an exit in a mismatch cycle after which a
// sequence starts waits for the sequence's release and is applied in the release cycle;
// (4) a pending exit waits while a mismatch repeats and is applied in the first cycle without.
module tb_recovery_exit #(
  parameter int unsigned Preset = 0
);
  import dl_hmr_pkg::*;

  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  localparam int unsigned N = Cfg.NumCores;
  localparam int unsigned MaxCycles = 2000;

  logic              clk;
  logic              rst_n;
  logic              req_valid;
  logic              req_en;
  logic              triple_started;
  logic              mismatch;
  logic              rec_busy;
  logic              group_release;
  logic              triple_active;
  logic              triple_next;
  sl_state_e         state;
  logic      [N-1:0] clear;
  logic      [N-1:0] helpers;
  logic              pair_active;
  logic              pair_next;
  logic              state_triple;
  logic              aborted_pair;
  logic              aborted_triple;
  logic              lock;
  logic      [N-1:0] helper_irq;
  logic      [N-1:0] saved;
  logic      [N-1:0] pending;
  logic      [N-1:0] returning;
  logic      [N-1:0] resv_clear;
  logic              group_event;

  dl_hmr_splitlock #(
    .Cfg (Cfg),
    .Slot(0)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .req_valid_i     (req_valid),
    .req_triple_i    (1'b1),
    .req_en_i        (req_en),
    .req_main_i      (1'b1),
    .pair_started_i  (1'b0),
    .triple_started_i(triple_started),
    .held_i          (1'b0),
    .mismatch_i      (mismatch),
    .core_meet_i     ('0),
    .sp_saved_i      ('0),
    .rec_busy_i      (rec_busy),
    .rec_held_i      (1'b0),
    .sync_fail_i     (1'b0),
    .group_release_i (group_release),
    .pair_active_o   (pair_active),
    .triple_active_o (triple_active),
    .pair_next_o     (pair_next),
    .triple_next_o   (triple_next),
    .state_o         (state),
    .state_triple_o  (state_triple),
    .aborted_pair_o  (aborted_pair),
    .aborted_triple_o(aborted_triple),
    .lock_o          (lock),
    .helper_irq_o    (helper_irq),
    .saved_o         (saved),
    .pending_o       (pending),
    .clear_o         (clear),
    .returning_o     (returning),
    .resv_clear_o    (resv_clear),
    .group_event_o   (group_event)
  );

  dl_common_tb_pkg::dl_tb_report rpt = new("recovery_exit");

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Inputs change one time unit after the rising edge; checks are made before the next edge.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Forms triple 0 before its cores start (case 3), then marks it started.
  task automatic form(string what);
    triple_started = 1'b0;
    req_valid      = 1'b1;
    req_en         = 1'b1;
    step();
    req_valid = 1'b0;
    rpt.check(triple_active && state == SlIdle, $sformatf("%s: triple not formed", what));
    triple_started = 1'b1;
    step();
  endtask

  // The exit request of this cycle (EN = 0), with the mismatch input of this cycle.
  task automatic request_exit(bit with_mismatch);
    req_valid = 1'b1;
    req_en    = 1'b0;
    mismatch  = with_mismatch;
    #1;
  endtask

  // In a cycle in which the exit is applied: the helpers cleared, independent next cycle.
  task automatic expect_applied(string what);
    rpt.check(clear == helpers && !triple_next, $sformatf(
              "%s: exit not applied (clear %b, next %b)", what, clear, triple_next));
  endtask

  task automatic expect_waiting(string what);
    rpt.check(clear == '0 && triple_next, $sformatf(
              "%s: exit applied (clear %b, next %b)", what, clear, triple_next));
  endtask

  initial begin
    helpers = '0;
    for (int i = 1; i < 3; i++) helpers[dl_pkg::dl_triple_member(Cfg, 0, i)] = 1'b1;
    rst_n          = 1'b0;
    req_valid      = 1'b0;
    req_en         = 1'b0;
    triple_started = 1'b0;
    mismatch       = 1'b0;
    rec_busy       = 1'b0;
    group_release  = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    step();

    // (1) no mismatch: the exit is applied in its acceptance cycle
    form("plain exit");
    request_exit(1'b0);
    expect_applied("plain exit");
    step();
    req_valid = 1'b0;
    rpt.check(!triple_active && state == SlIdle, "plain exit: still active");

    // (2) mismatch, no sequence follows: EXIT for one cycle, applied in the next
    form("exit, no sequence");
    request_exit(1'b1);
    expect_waiting("exit, no sequence: acceptance cycle");
    step();
    req_valid = 1'b0;
    mismatch  = 1'b0;
    #1;
    rpt.check(triple_active && state == SlExit, "exit, no sequence: not pending in EXIT");
    expect_applied("exit, no sequence: next cycle");
    step();
    rpt.check(!triple_active && state == SlIdle, "exit, no sequence: still active");

    // (3) mismatch, the recovery unit's sequence starts in the next cycle: the exit waits for
    // its release and is applied in the release cycle
    form("exit during a sequence");
    request_exit(1'b1);
    expect_waiting("exit during a sequence: acceptance cycle");
    step();
    req_valid = 1'b0;
    mismatch  = 1'b0;
    rec_busy  = 1'b1;
    for (int t = 0; t < 25; t++) begin
      #1;
      rpt.check(triple_active && state == SlExit, $sformatf(
                "exit during a sequence: cycle %0d not pending", t));
      expect_waiting($sformatf("exit during a sequence: cycle %0d", t));
      step();
    end
    group_release = 1'b1;
    #1;
    expect_applied("exit during a sequence: release cycle");
    step();
    group_release = 1'b0;
    rec_busy      = 1'b0;
    #1;
    rpt.check(!triple_active && state == SlIdle, "exit during a sequence: still active");

    // (4) the pending exit waits while the mismatch input repeats, with no sequence running
    form("repeated mismatch");
    request_exit(1'b1);
    step();
    req_valid = 1'b0;
    for (int t = 0; t < 3; t++) begin
      #1;
      expect_waiting($sformatf("repeated mismatch: cycle %0d", t));
      step();
    end
    mismatch = 1'b0;
    #1;
    expect_applied("repeated mismatch: first cycle without");
    step();
    rpt.check(!triple_active && state == SlIdle, "repeated mismatch: still active");

    step();
    rpt.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  end

  initial begin
    #(MaxCycles * 10);
    dl_common_tb_pkg::dl_tb_report::timeout("simulation did not end");
  end

endmodule
