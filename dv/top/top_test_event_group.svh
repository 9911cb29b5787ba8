// top_test_event_group: interrupt routing with a group formed. Pair 0 (cores 0 and N/2) is
// formed by the host before FETCH_EN and runs core 0's top_event.c in its interrupt phase only;
// the other cores run their own. Lines 0 .. 7 get random priorities and random targets among
// the logical cores (never the helper); line HelperLine is enabled for the helper's target
// only, and the host sets the helper's MSIP: while the group exists both stay pending in the
// event unit (the helper is no logical core, its slot's inputs are not used). The redundancy
// unit's boundary model of the group tests checks that both members of the pair receive
// bit-identical interrupt inputs and commit the same stream; the unit monitor compares every
// core slot's interrupt inputs and every claim with the models. End checks: HelperLine pending
// and never claimed, the helper's MSIP still 1, nothing else pending or in service, every
// program's result words (phase, claims against its slot's valid claims, one timer interrupt).
class top_test_event_group extends top_group_base;
  localparam int unsigned RandLines = 8;
  localparam int unsigned HelperLine = 40;

  int unsigned helper_core;

  function new(top_cfg cfg);
    super.new(cfg);
    pair_on[0] = 1'b1;
    update_groups();
    follow_mains();
    helper_core = pair_member(0, 1);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      env.skip_range(c, env.prog_symbol(main_of[c], "tb_unit_begin"), env.prog_symbol(
                     main_of[c], "tb_unit_end"));
    end
    env.rpt.check(env.unit_mon.present(), "the cluster has no event unit to test");
  endfunction

  function logic [31:0] res_addr(int unsigned core, int unsigned word);
    return cfg.spm_shared() + 32'h40 + 32'(32'h40 * core) + 32'(4 * word);
  endfunction

  task spm_write(logic [31:0] core_addr, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_spm(core_addr), value, resp);
    env.expect_resp($sformatf("write %h", core_addr), resp, 2'b00);
  endtask

  task spm_read(logic [31:0] core_addr, output logic [31:0] value);
    logic [1:0] resp;
    env.host.read32(cfg.slv_spm(core_addr), value, resp);
    env.expect_resp($sformatf("read %h", core_addr), resp, 2'b00);
  endtask

  task reg_write(dl_pkg::dl_page_e page, logic [11:0] offset, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(page, offset), value, resp);
    env.expect_resp($sformatf("write page %0d offset %h", page, offset), resp, 2'b00);
  endtask

  task reg_read(dl_pkg::dl_page_e page, logic [11:0] offset, output logic [31:0] value);
    logic [1:0] resp;
    env.host.read32(cfg.slv_reg(page, offset), value, resp);
    env.expect_resp($sformatf("read page %0d offset %h", page, offset), resp, 2'b00);
  endtask

  // Counter, flags (done 0, hold 0, interrupt phase only) and phase words; the controller.
  task prepare();
    logic [63:0] lines[dl_pkg::MaxCores];
    spm_write(cfg.spm_shared() + 32'h10, 32'h0);
    for (int unsigned w = 0; w < 8; w++) spm_write(cfg.spm_shared() + 32'h20 + 32'(4 * w), 0);
    spm_write(cfg.spm_shared() + 32'h28, 32'h1);
    for (int unsigned c = 0; c < cfg.num_cores; c++) spm_write(res_addr(c, 0), 32'h0);
    repeat (2) @(posedge env.ctrl.clk_core_i);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      for (int b = 0; b < 4; b++) begin
        dl_cluster_model_spm_forget(env.host_sb.model, env.host_sb.spm_offset(res_addr(c, 0)) + b);
      end
    end
    foreach (lines[t]) lines[t] = '0;
    for (int unsigned l = 0; l < RandLines; l++) begin
      int unsigned t;
      reg_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * l), $urandom_range(2, 1));
      // one or two logical targets, never the helper
      for (int k = 0; k < 2; k++) begin
        do t = $urandom_range(cfg.num_cores - 1); while (t == helper_core);
        lines[t][l] = 1'b1;
      end
    end
    reg_write(dl_pkg::PageIrqCtrl, 12'h100 + 12'(4 * HelperLine), 2);
    lines[helper_core][HelperLine] = 1'b1;
    for (int unsigned t = 0; t < cfg.num_cores; t++) begin
      reg_write(dl_pkg::PageIrqCtrl, 12'h200 + 12'(32 * t), lines[t][31:0]);
      reg_write(dl_pkg::PageIrqCtrl, 12'h204 + 12'(32 * t), lines[t][63:32]);
    end
  endtask

  task wait_phase3();
    bit all;
    all = 1'b0;
    while (!all) begin
      all = 1'b1;
      for (int unsigned c = 0; c < cfg.num_cores; c++) begin
        logic [31:0] v;
        if (helper[c] || env.mon[c].done) continue;
        spm_read(res_addr(c, 0), v);
        if (v < 3) all = 1'b0;
      end
      if (!all) repeat (200) @(posedge env.ctrl.clk_core_i);
    end
  endtask

  task traffic();
    env.irq.stop = 1'b0;
    fork
      env.irq.random_traffic((64'(1) << RandLines) - 1, 40, 900);
      begin
        repeat (12) begin
          int unsigned t;
          repeat ($urandom_range(1500, 300)) @(posedge env.ctrl.clk_core_i);
          do t = $urandom_range(cfg.num_cores - 1); while (t == helper_core);
          reg_write(dl_pkg::PageEvent, 12'h210 + 12'(32 * t), 1);
        end
        env.irq.stop = 1'b1;
      end
    join
    env.irq.release_all();
    env.irq.wait_settled();
  endtask

  task drain();
    logic [31:0] p_lo;
    logic [31:0] p_hi;
    logic [31:0] c_lo;
    logic [31:0] c_hi;
    int unsigned polls;
    polls = 0;
    do begin
      repeat (100) @(posedge env.ctrl.clk_core_i);
      reg_read(dl_pkg::PageIrqCtrl, 12'h080, p_lo);
      reg_read(dl_pkg::PageIrqCtrl, 12'h084, p_hi);
      reg_read(dl_pkg::PageIrqCtrl, 12'h088, c_lo);
      reg_read(dl_pkg::PageIrqCtrl, 12'h08C, c_hi);
      polls++;
    end while ((({p_hi, p_lo} & ~(64'(1) << HelperLine)) != 0 || {c_hi, c_lo} != 0) &&
               (polls < 500));
    grpt.check(({p_hi, p_lo} & ~(64'(1) << HelperLine)) == 0 && {c_hi, c_lo} == 0, $sformatf(
               "pending %h, in service %h after the drain", {p_hi, p_lo}, {c_hi, c_lo}));
    grpt.check(p_hi[HelperLine-32] && !c_hi[HelperLine-32], $sformatf(
               "line %0d (the helper's target only): pending %b, claimed %b",
               HelperLine,
               p_hi[HelperLine-32],
               c_hi[HelperLine-32]
               ));
  endtask

  task finish_cores();
    int unsigned rounds;
    bit all_done;
    spm_write(cfg.spm_shared() + 32'h20, 32'h1);
    rounds = 0;
    do begin
      all_done = 1'b1;
      for (int unsigned c = 0; c < cfg.num_cores; c++) begin
        if (helper[c] || env.mon[c].done) continue;
        all_done = 1'b0;
        reg_write(dl_pkg::PageEvent, 12'h210 + 12'(32 * c), 1);
      end
      repeat (500) @(posedge env.ctrl.clk_core_i);
      rounds++;
    end while (!all_done && (rounds < 100));
  endtask

  task check_results();
    logic [31:0] v;
    reg_read(dl_pkg::PageEvent, 12'h210 + 12'(32 * helper_core), v);
    grpt.check(v == 1, $sformatf("the helper's MSIP reads %h, expected 1 (pending)", v));
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      logic [31:0] r[6];
      if (helper[c]) continue;
      for (int unsigned w = 0; w < 6; w++) spm_read(res_addr(c, w), r[w]);
      $display("program of core%0d: phase %0d, %0d claims (%0d empty), %0d software, %0d timer", c,
               r[0], r[1], r[2], r[4], r[5]);
      grpt.check(r[0] == 4, $sformatf("program of core%0d ended in phase %0d", c, r[0]));
      grpt.check(longint'(r[1]) == env.unit_mon.claims_valid[c], $sformatf(
                 "program of core%0d counted %0d claims, its slot made %0d",
                 c,
                 r[1],
                 env.unit_mon.claims_valid[c]
                 ));
      grpt.check(r[5] == 1, $sformatf("program of core%0d took %0d timer interrupts", c, r[5]));
    end
    grpt.check(env.unit_mon.claims_valid[helper_core] == 0, "the helper's slot claimed a line");
  endtask

  virtual task body();
    fork
      model_run();
    join_none
    prepare();
    set_modes();
    env.boot();
    wait_phase3();
    reg_write(dl_pkg::PageEvent, 12'h210 + 12'(32 * helper_core), 1);
    env.irq.raise(HelperLine);
    traffic();
    env.irq.lower(HelperLine);
    env.irq.wait_settled();
    drain();
    finish_cores();
    wait_ends();
    check_results();
    end_run();
    finish();
  endtask
endclass
