// tb_hmr_splitlock: directed test of the redundancy unit's mode requests and split-lock state
// machines (dl_hmr alone), written from the redundancy unit document (Mode requests, Split-lock)
// and the rapid recovery unit document (Outputs to the cores and to dl_hmr). The cores are
// bundle drivers (sleep, wake, data requests; all other outputs 0, so members agree); the slots
// answer grants and responses as the test says; a recovery stub per group slot answers a lock
// request like the recovery unit's lock sequence (busy and hold from the cycle after the
// request, one clear cycle, release; or a sync failure). Every output the test checks is
// recorded per cycle, and expectations name the cycle the document gives (request accepted in
// cycle t: new mode, state and helper interrupts from t + 1; clears, reservation clears and
// group events registered, in t + 1).
// Sequence, on triple 0 and pair 0 (and at flow-offload pair 1, which overlaps triple 0):
// formation before start (case 3) and a quiet split (case 8); start; a host enable of a started
// group rejected (case 5); entry by the main core with helper interrupts, SAVED, no lock while a
// member is awake or has an access outstanding, the lock (hold, sync request, ACTIVE, SYNC), the
// lock sequence and its release (group event, reservation clears); an overlapping enable
// rejected during ENTRY; exit by the group (helpers cleared for one cycle with the hold, the
// main core not); an aborted entry (ABORTED, the saved helper returning and cleared once it
// sleeps, an unsaved helper that saves later also returning); a failed lock sequence (helpers
// cleared, ABORTED); an exit requested during the lock sequence (EXIT, applied after the release).
module tb_hmr_splitlock #(
  parameter int unsigned Preset = 0
);
  import dl_hmr_pkg::*;

  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  localparam int unsigned N = Cfg.NumCores;
  localparam int unsigned G = dl_pkg::dl_group_slots(Cfg);
  localparam int unsigned NT = N / 3;
  localparam int unsigned SrcHost = N;  // slave-port register path
  localparam int unsigned MaxCycles = 4000;

  logic clk;
  logic rst_n;

  core_out_t             [N-1:0] core_out;
  core_in_t              [N-1:0] core_in;
  logic                  [N-1:0] core_hold;
  logic                  [N-1:0] core_clear;
  core_out_t             [N-1:0] slot_out;
  core_in_t              [N-1:0] slot_in;
  logic                          reg_req_valid;
  logic                          reg_req_ready;
  dl_pkg::dl_reg_req_t           reg_req;
  logic                          reg_rsp_valid;
  dl_pkg::dl_reg_rsp_t           reg_rsp;
  hmr_mode_e             [G-1:0] group_mode;
  logic                  [N-1:0] core_helper;
  logic                  [N-1:0] resv_clear;
  logic                  [G-1:0] group_mismatch;
  logic                  [N-1:0] core_mismatch;
  logic                  [G-1:0] group_nomajority;
  logic                  [N-1:0] helper_irq;
  logic                  [G-1:0] group_event;
  logic                  [G-1:0] sync_req;
  logic                  [N-1:0] sp_write;
  logic                  [N-1:0] sp_write_zero;
  logic                  [G-1:0] rec_hold;
  logic                  [G-1:0] rec_clear;
  logic                  [G-1:0] rec_busy;
  logic                  [G-1:0] rec_held;
  logic                  [G-1:0] sync_fail;
  logic                  [G-1:0] group_release;
  logic                  [G-1:0] fault_valid;
  dl_pkg::dl_fault_e     [G-1:0] fault_code;
  logic                          irq_host;

  dl_hmr #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .core_out_i        (core_out),
    .core_in_o         (core_in),
    .core_hold_o       (core_hold),
    .core_clear_o      (core_clear),
    .slot_out_o        (slot_out),
    .slot_in_i         (slot_in),
    .reg_req_valid_i   (reg_req_valid),
    .reg_req_ready_o   (reg_req_ready),
    .reg_req_i         (reg_req),
    .reg_rsp_valid_o   (reg_rsp_valid),
    .reg_rsp_ready_i   (1'b1),
    .reg_rsp_o         (reg_rsp),
    .group_mode_o      (group_mode),
    .core_helper_o     (core_helper),
    .resv_clear_o      (resv_clear),
    .group_mismatch_o  (group_mismatch),
    .core_mismatch_o   (core_mismatch),
    .group_nomajority_o(group_nomajority),
    .helper_irq_o      (helper_irq),
    .group_event_o     (group_event),
    .sync_req_o        (sync_req),
    .sp_write_o        (sp_write),
    .sp_write_zero_o   (sp_write_zero),
    .rec_hold_i        (rec_hold),
    .rec_clear_i       (rec_clear),
    .rec_member_hold_i ('0),
    .rec_busy_i        (rec_busy),
    .rec_held_i        (rec_held),
    .sync_fail_i       (sync_fail),
    .group_release_i   (group_release),
    .rec_event_valid_i ('0),
    .rec_event_i       ('0),
    .fault_valid_o     (fault_valid),
    .fault_code_o      (fault_code),
    .irq_host_o        (irq_host)
  );

  dl_common_tb_pkg::dl_tb_report rpt = new("hmr_splitlock");

  // ---------------------------------------------------------------------------------------------
  // Clock, cycle count, per-cycle records (sampled just after each rising edge)
  // ---------------------------------------------------------------------------------------------

  int unsigned cyc;  // during cycle i (after its edge's records), cyc is i + 1
  logic [N-1:0] rec_clear_h   [MaxCycles];
  logic [N-1:0] rec_hold_h    [MaxCycles];
  logic [N-1:0] rec_irq_h     [MaxCycles];
  logic [N-1:0] rec_resv_h    [MaxCycles];
  logic [G-1:0] rec_event_h   [MaxCycles];
  logic [G-1:0] rec_sync_h    [MaxCycles];
  logic [N-1:0] rec_kill_h    [MaxCycles];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      cyc <= cyc + 1;
      if (cyc < MaxCycles) begin
        rec_clear_h[cyc] = core_clear;
        rec_hold_h[cyc]  = core_hold;
        rec_irq_h[cyc]   = helper_irq;
        rec_resv_h[cyc]  = resv_clear;
        rec_event_h[cyc] = group_event;
        rec_sync_h[cyc]  = sync_req;
        for (int c = 0; c < N; c++) rec_kill_h[cyc][c] = slot_out[c].fetch_kill;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Membership (redundancy unit document, Groups)
  // ---------------------------------------------------------------------------------------------

  function automatic logic [N-1:0] pair_mask(int unsigned k);
    return (N'(1) << k) | (N'(1) << (k + N / 2));
  endfunction

  function automatic logic [N-1:0] triple_mask(int unsigned k);
    return (N'(1) << k) | (N'(1) << (k + NT)) | (N'(1) << (k + 2 * NT));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Core bundles, slot answers, recovery stub
  // ---------------------------------------------------------------------------------------------

  logic [N-1:0] sleep;
  logic [N-1:0] wake;
  logic [N-1:0] req_valid;
  logic [N-1:0] fetch_en;
  logic [N-1:0] rsp_now;
  logic [N-1:0] fetch_valid;
  logic [N-1:0] fetch_rsp_now;
  bit           stub_fail[G];
  int unsigned  stub_step[G];  // 0 idle, then cycles since the request was seen

  always_comb begin
    for (int c = 0; c < N; c++) begin
      core_out[c]                = '0;
      core_out[c].sleep          = sleep[c];
      core_out[c].wake           = wake[c];
      core_out[c].data_req_valid = req_valid[c];
      core_out[c].fetch_req_valid = fetch_valid[c];
      slot_in[c]                 = '0;
      slot_in[c].hart_id         = 32'(c);
      slot_in[c].boot_addr       = dl_pkg::BootAddrDefault;
      slot_in[c].fetch_enable    = fetch_en[c];
      slot_in[c].clock_en        = 1'b1;
      // the slots grant every request at once; the test answers it with rsp_now
      slot_in[c].data_gnt        = slot_out[c].data_req_valid;
      slot_in[c].data_rsp_valid  = rsp_now[c];
      // the L0s accept every fetch; the test answers it with fetch_rsp_now
      slot_in[c].fetch_req_ready = 1'b1;
      slot_in[c].fetch_rsp_valid = fetch_rsp_now[c];
    end
  end

  // Lock sequence as the recovery unit runs it: the request seen at the end of cycle t, busy and
  // hold from t + 1, clear in t + 3, release in t + StubRelease, busy low after it; or, with
  // stub_fail, sync_fail in t + 4 and busy low from t + 5.
  localparam int unsigned StubRelease = 12;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < G; g++) stub_step[g] <= 0;
    end else begin
      for (int g = 0; g < G; g++) begin
        if (stub_step[g] == 0) begin
          if (sync_req[g]) stub_step[g] <= 1;
        end else if (stub_step[g] == StubRelease || (stub_fail[g] && stub_step[g] == 4)) begin
          stub_step[g] <= 0;
        end else begin
          stub_step[g] <= stub_step[g] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < G; g++) begin
      rec_busy[g]      = stub_step[g] != 0;
      rec_hold[g]      = stub_step[g] != 0;
      rec_clear[g]     = !stub_fail[g] && stub_step[g] == 3;
      group_release[g] = !stub_fail[g] && stub_step[g] == StubRelease;
      sync_fail[g]     = stub_fail[g] && stub_step[g] == 4;
      rec_held[g]      = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Register accesses: the acceptance cycle of the last one
  // ---------------------------------------------------------------------------------------------

  int unsigned acc_cyc;

  task automatic reg_access(bit we, logic [11:0] offset, logic [31:0] wdata, int unsigned src,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    reg_req_valid  = 1'b1;
    reg_req        = '0;
    reg_req.offset = offset;
    reg_req.we     = we;
    reg_req.be     = 4'hF;
    reg_req.wdata  = wdata;
    reg_req.src    = dl_pkg::RegSrcBits'(src);
    while (!reg_req_ready) @(negedge clk);
    @(posedge clk);
    // the cycle that this edge ends
    acc_cyc = cyc - 1;
    #2;
    reg_req_valid = 1'b0;
    while (!reg_rsp_valid) @(posedge clk);
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
    rpt.check(reg_rsp.src == dl_pkg::RegSrcBits'(src),
              $sformatf("response to %h tagged %0d, expected %0d", offset, reg_rsp.src, src));
  endtask

  task automatic wr(logic [11:0] offset, logic [31:0] wdata, int unsigned src);
    logic [31:0] d;
    logic        e;
    reg_access(1'b1, offset, wdata, src, d, e);
    rpt.check(!e, $sformatf("write %h: error response", offset));
  endtask

  task automatic rd(logic [11:0] offset, output logic [31:0] d);
    logic e;
    reg_access(1'b0, offset, '0, SrcHost, d, e);
    rpt.check(!e, $sformatf("read %h: error response", offset));
  endtask

  task automatic expect_reg(string what, logic [11:0] offset, logic [31:0] mask,
                            logic [31:0] want);
    logic [31:0] d;
    rd(offset, d);
    rpt.check((d & mask) == (want & mask),
              $sformatf("%s: %h reads %h, expected %h under mask %h", what, offset, d, want,
                        mask));
  endtask

  function automatic logic [11:0] mode_off(bit triple, int unsigned k);
    return triple ? OffTripleMode0 + 12'(4 * k) : OffPairMode0 + 12'(4 * k);
  endfunction

  // Mode register fields: EN, ACTIVE, SL_STATE, REJECTED, ABORTED.
  localparam logic [31:0] MaskMode = 32'h0000_0333;

  function automatic logic [31:0] mode_word(bit en, bit active, sl_state_e st, bit rej,
                                            bit abo);
    return 32'(en) | (32'(active) << 1) | (32'(st) << 4) | (32'(rej) << 8) | (32'(abo) << 9);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks over the records
  // ---------------------------------------------------------------------------------------------

  // Cycles in [from, to] in which bit b of a record is 1.
  typedef enum {
    RecClear,
    RecResv
  } record_e;

  function automatic int unsigned count_bit(record_e which, int unsigned b, int unsigned from,
                                            int unsigned to);
    int unsigned n;
    n = 0;
    for (int unsigned t = from; t <= to && t < MaxCycles; t++) begin
      if (which == RecClear ? rec_clear_h[t][b] : rec_resv_h[t][b]) n++;
    end
    return n;
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  // The group's members were cleared for exactly one cycle each since cycle from (helpers
  // only, or every member), with the hold in that cycle.
  task automatic check_clears(string what, logic [N-1:0] want, int unsigned from,
                              int unsigned clear_cyc);
    for (int unsigned c = 0; c < N; c++) begin
      int unsigned n;
      n = count_bit(RecClear, c, from, cyc - 1);
      if (want[c]) begin
        rpt.check(n == 1 && rec_clear_h[clear_cyc][c] && rec_hold_h[clear_cyc][c],
                  $sformatf("%s: core %0d cleared %0d cycles, expected 1 in cycle %0d with hold",
                            what, c, n, clear_cyc));
      end else begin
        rpt.check(n == 0, $sformatf("%s: core %0d cleared %0d cycles, expected none", what, c,
                                    n));
      end
    end
  endtask

  // Reservation clears: exactly the cores in want, in cycle at, none else since from.
  task automatic check_resv(string what, logic [N-1:0] want, int unsigned from, int unsigned at);
    for (int unsigned c = 0; c < N; c++) begin
      int unsigned n;
      n = count_bit(RecResv, c, from, cyc - 1);
      rpt.check(n == (want[c] ? 1 : 0) && (!want[c] || rec_resv_h[at][c]),
                $sformatf("%s: core %0d reservation clear %0d cycles, expected %0d in cycle %0d",
                          what, c, n, want[c] ? 1 : 0, at));
    end
  endtask

  task automatic check_event(string what, int unsigned g, int unsigned from, int unsigned at);
    int unsigned n;
    n = 0;
    for (int unsigned t = from; t < cyc && t < MaxCycles; t++) if (rec_event_h[t][g]) n++;
    rpt.check(n == 1 && rec_event_h[at][g],
              $sformatf("%s: group event %0d high %0d cycles, expected once in cycle %0d", what,
                        g, n, at));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------------

  // Entry of group (triple or pair) k by its main core up to the lock; returns the lock cycle
  // (first cycle of SYNC). Helpers in saves save in that order, then everyone sleeps.
  task automatic enter(bit triple, int unsigned k, output int unsigned lock_cyc);
    logic [N-1:0] members;
    logic [N-1:0] helpers;
    int unsigned  t0;
    members = triple ? triple_mask(k) : pair_mask(k);
    helpers = members & ~(N'(1) << k);
    wr(mode_off(triple, k), 32'h1, k);
    t0 = acc_cyc;
    wait_cycles(1);
    rpt.check(rec_irq_h[t0+1] == helpers && rec_irq_h[t0] == '0,
              $sformatf("entry of %s %0d: helper interrupts %b in the next cycle, expected %b",
                        triple ? "triple" : "pair", k, rec_irq_h[t0+1], helpers));
    expect_reg("entry: ENTRY", mode_off(triple, k), MaskMode, mode_word(1, 0, SlEntry, 0, 0));
    expect_reg("entry: SPLIT_STATUS", OffSplitStatus, 32'h00FF_FFFF, 32'(helpers) << 8);
    // every member asleep and idle, no helper saved: no lock
    sleep = sleep | members;
    wait_cycles(5);
    rpt.check(sync_req[k] == 1'b0 && (core_hold & members) == '0,
              "entry: locked before the helpers saved");
    // the main core awake while the helpers save
    wake[k] = 1'b1;
    // every helper saves; the interrupt falls in the cycle after its SP write
    for (int unsigned c = 0; c < N; c++) begin
      if (!helpers[c]) continue;
      wr(OffSp0 + 12'(4 * c), 32'h1000_0F00 + 32'(c), c);
      wait_cycles(1);
      rpt.check(rec_irq_h[acc_cyc][c] && !rec_irq_h[acc_cyc+1][c],
                $sformatf("helper %0d: interrupt still up after its save", c));
      expect_reg("entry: SAVED", OffSplitStatus, 32'(N'(1) << c), 32'(N'(1) << c));
    end
    // every helper saved, the main core awake: no lock
    wait_cycles(5);
    rpt.check(sync_req[k] == 1'b0 && (core_hold & members) == '0,
              "entry: locked while the main core's wake is up");
    // an access of the main slot outstanding: no lock until its response
    wake[k] = 1'b0;
    @(negedge clk);
    req_valid[k] = 1'b1;
    @(negedge clk);
    req_valid[k] = 1'b0;
    wait_cycles(4);
    rpt.check(sync_req[k] == 1'b0, "entry: locked with an access outstanding");
    @(negedge clk);
    rsp_now[k] = 1'b1;
    @(negedge clk);
    rsp_now[k] = 1'b0;
    // lock in the cycle after the response at the latest (the slot is idle from then on)
    lock_cyc = 0;
    for (int unsigned w = 0; w < 4 && lock_cyc == 0; w++) begin
      @(posedge clk);
      #2;
      if (sync_req[k]) lock_cyc = cyc - 1;
    end
    rpt.check(lock_cyc != 0, "entry: no lock once every member met");
    rpt.check((rec_hold_h[lock_cyc] & members) == members,
              "entry: members not held in the first cycle of the lock");
    rpt.check(group_mode[k] == (triple ? HmrTriple : HmrDual),
              $sformatf("entry: group mode %0d after the lock", group_mode[k]));
    rpt.check(rec_kill_h[lock_cyc][k] && !rec_kill_h[lock_cyc+1][k],
              "entry: no fetch kill at the main slot in the first cycle of the lock only");
    rpt.check(rec_resv_h[lock_cyc] == members && rec_resv_h[lock_cyc-1] == '0,
              $sformatf("entry: reservation clears %b in the first cycle of the lock",
                        rec_resv_h[lock_cyc]));
  endtask

  // Waits for the release of the lock sequence and checks its end.
  task automatic finish_lock(bit triple, int unsigned k, int unsigned lock_cyc);
    logic [N-1:0] members;
    members = triple ? triple_mask(k) : pair_mask(k);
    // stub: request seen in lock_cyc, clear in lock_cyc + 3, release in lock_cyc + StubRelease
    while (cyc - 1 < lock_cyc + StubRelease + 2) wait_cycles(1);
    rpt.check((rec_clear_h[lock_cyc+3] & members) == members,
              "lock sequence: the recovery unit's clear did not reach every member");
    rpt.check(!rec_sync_h[lock_cyc+StubRelease+1][k] && rec_sync_h[lock_cyc+StubRelease][k],
              "lock sequence: sync request not up until the release");
    check_event("lock release", k, lock_cyc, lock_cyc + StubRelease + 1);
    rpt.check(rec_resv_h[lock_cyc+StubRelease+1] == members,
              "lock sequence: no reservation clear of the members after the release");
    expect_reg("after the lock", mode_off(triple, k), MaskMode, mode_word(1, 1, SlIdle, 0, 0));
    expect_reg("after the lock: SPLIT_STATUS", OffSplitStatus, 32'h00FF_FFFF, 32'h0);
    rpt.check((core_hold & members) == '0, "after the lock: members still held");
  endtask

  initial begin
    logic [31:0] d;
    logic [N-1:0] members;
    logic [N-1:0] helpers;
    int unsigned  lock_cyc;
    int unsigned  t0;
    int unsigned  n;

    rst_n         = 1'b0;
    cyc           = 0;
    reg_req_valid = 1'b0;
    reg_req       = '0;
    sleep         = '0;
    wake          = '0;
    req_valid     = '0;
    rsp_now       = '0;
    fetch_valid   = '0;
    fetch_rsp_now = '0;
    fetch_en      = '0;
    for (int g = 0; g < G; g++) stub_fail[g] = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait_cycles(2);

    members = triple_mask(0);
    helpers = members & ~N'(1);

    // case 3 and case 8: a group before its cores start forms and splits at once, no clear
    wr(mode_off(1, 0), 32'h1, SrcHost);
    t0 = acc_cyc;
    wait_cycles(2);
    check_resv("formation", members, t0, t0 + 1);
    check_event("formation", 0, t0, t0 + 1);
    expect_reg("formed before start", mode_off(1, 0), MaskMode, mode_word(1, 1, SlIdle, 0, 0));
    wr(mode_off(1, 0), 32'h0, SrcHost);
    t0 = acc_cyc;
    wait_cycles(2);
    check_clears("split before start", '0, t0, 0);
    check_event("split before start", 0, t0, t0 + 1);
    expect_reg("split before start", mode_off(1, 0), MaskMode, mode_word(0, 0, SlIdle, 0, 0));

    // start every core
    fetch_en = '1;
    wait_cycles(2);

    // case 5: the host may not enter a started group
    wr(mode_off(1, 0), 32'h1, SrcHost);
    wait_cycles(1);
    expect_reg("host enable of a started triple", mode_off(1, 0), MaskMode,
               mode_word(0, 0, SlIdle, 1, 0));
    rpt.check(helper_irq == '0, "a rejected enable raised helper interrupts");
    rd(OffFaultHead, d);
    rpt.check(d[31] && d[3:0] == 4'(dl_pkg::FaultModeReject),
              $sformatf("rejected enable: FAULT_HEAD %h, expected a FaultModeReject entry", d));
    wr(OffFaultPop, 32'h1, SrcHost);

    // case 4: entry by the main core, lock, lock sequence
    enter(1, 0, lock_cyc);
    // an overlapping pair during the lock is rejected (case 1)
    if (N > 3) begin
      wr(mode_off(0, 1), 32'h1, 1);
      expect_reg("pair 1 during the triple's lock", mode_off(0, 1), MaskMode,
                 mode_word(0, 0, SlIdle, 1, 0));
      wr(OffFaultPop, 32'h1, SrcHost);
    end
    finish_lock(1, 0, lock_cyc);
    sleep = '0;

    // case 10: exit by the group (requester: its main slot)
    wr(mode_off(1, 0), 32'h0, 0);
    t0 = acc_cyc;
    wait_cycles(3);
    check_clears("exit", helpers, t0, t0 + 1);
    rpt.check((rec_kill_h[t0+1] & helpers) == helpers,
              "exit: no fetch kill at the helpers' slots in their clear cycle");
    check_resv("exit", members, t0, t0 + 1);
    check_event("exit", 0, t0, t0 + 1);
    expect_reg("after the exit", mode_off(1, 0), MaskMode, mode_word(0, 0, SlIdle, 0, 0));
    rpt.check(core_helper == '0, "helpers still flagged after the exit");
    // the helpers' boot code reloads and clears its SP register: no effect
    for (int unsigned c = 0; c < N; c++) if (helpers[c]) wr(OffSp0 + 12'(4 * c), 32'h0, c);
    rd(OffSplitStatus, d);
    rpt.check(d[23:16] == '0, $sformatf("RETURNING %b after SP writes of 0", d[23:16]));

    // case 6: abort; the saved helper returns, an unsaved one that saves later also
    wr(mode_off(1, 0), 32'h1, 0);
    wait_cycles(2);
    begin
      int unsigned h0;
      int unsigned h1;
      h0 = NT;
      h1 = 2 * NT;
      wr(OffSp0 + 12'(4 * h0), 32'h1000_0E00, h0);
      wr(mode_off(1, 0), 32'h0, SrcHost);
      t0 = acc_cyc;
      wait_cycles(2);
      rpt.check(helper_irq == '0, "abort: helper interrupts still up");
      check_event("abort", 0, t0, t0 + 1);
      expect_reg("abort", mode_off(1, 0), MaskMode, mode_word(0, 0, SlIdle, 0, 1));
      rd(OffSplitStatus, d);
      rpt.check(d[23:16] == 8'(N'(1) << h0),
                $sformatf("abort: RETURNING %b, expected the saved helper %0d", d[23:16], h0));
      // the late helper saves after the abort: returning too
      wr(OffSp0 + 12'(4 * h1), 32'h1000_0D00, h1);
      rd(OffSplitStatus, d);
      rpt.check(d[23:16] == 8'((N'(1) << h0) | (N'(1) << h1)),
                $sformatf("abort: RETURNING %b after the late save", d[23:16]));
      // a returning core is cleared once it sleeps without wake and with its slot idle
      t0 = cyc;
      wait_cycles(4);
      rpt.check(count_bit(RecClear, h0, t0, cyc - 1) == 0, "returning core cleared awake");
      sleep[h0] = 1'b1;
      sleep[h1] = 1'b1;
      wait_cycles(3);
      for (int unsigned c = 0; c < N; c++) begin
        n = count_bit(RecClear, c, t0, cyc - 1);
        rpt.check(n == ((c == h0 || c == h1) ? 1 : 0),
                  $sformatf("returning: core %0d cleared %0d cycles", c, n));
      end
      rd(OffSplitStatus, d);
      rpt.check(d[23:16] == '0, $sformatf("RETURNING %b after the clears", d[23:16]));
      sleep = '0;
      wr(OffSp0 + 12'(4 * h0), 32'h0, h0);
      wr(OffSp0 + 12'(4 * h1), 32'h0, h1);
      // the next accepted request clears ABORTED
      wr(mode_off(1, 0), 32'h0, SrcHost);
      expect_reg("after an accepted request", mode_off(1, 0), MaskMode,
                 mode_word(0, 0, SlIdle, 0, 0));
    end

    // failed lock sequence: the helpers are cleared, the main core is not, ABORTED
    stub_fail[0] = 1'b1;
    enter(1, 0, lock_cyc);
    wait_cycles(8);
    // stub: sync_fail in lock_cyc + 4, independent from lock_cyc + 5
    check_clears("failed lock", helpers, lock_cyc + 4, lock_cyc + 5);
    check_event("failed lock", 0, lock_cyc + 1, lock_cyc + 5);
    expect_reg("failed lock", mode_off(1, 0), MaskMode, mode_word(1, 0, SlIdle, 0, 1));
    rpt.check(core_hold == '0, "failed lock: a core still held");
    stub_fail[0] = 1'b0;
    sleep = '0;
    for (int unsigned c = 0; c < N; c++) if (helpers[c]) wr(OffSp0 + 12'(4 * c), 32'h0, c);

    // case 7: exit requested during the lock sequence of pair 0, applied after the release
    members = pair_mask(0);
    helpers = members & ~N'(1);
    enter(0, 0, lock_cyc);
    wr(mode_off(0, 0), 32'h0, SrcHost);
    expect_reg("exit during the lock", mode_off(0, 0), MaskMode, mode_word(0, 1, SlExit, 0, 0));
    while (cyc - 1 < lock_cyc + StubRelease + 3) wait_cycles(1);
    check_clears("exit after the lock", helpers, lock_cyc + 4, lock_cyc + StubRelease + 1);
    expect_reg("exit after the lock", mode_off(0, 0), MaskMode, mode_word(0, 0, SlIdle, 0, 0));
    rpt.check(core_hold == '0 && group_mode[0] == HmrIndependent,
              "exit after the lock: still grouped or held");
    sleep = '0;

    rpt.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  end

  initial begin
    #200000;
    $display("FAIL: time-out");
    $fatal(1);
  end

endmodule
