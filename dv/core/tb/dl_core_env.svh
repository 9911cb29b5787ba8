// dl_core_env: the core test-bench environment. Builds the memory, the agents (fetch, data,
// interrupt, debug), the commit monitor, the Spike scoreboard, the tohost monitor and the backup
// checker; loads the program; applies reset; runs one clock loop that drives every agent at the
// falling edge and samples them one time unit later; handles the test-bench control page; and
// stops on the program's exit or on the cycle watchdog.
//
// Control page (0x800F_F000, in the fabric memory, so that Spike sees plain stores):
//   +0x00 IRQ_DELAY   cycles from an IRQ_SET write to the lines rising
//   +0x04 IRQ_SET     raise lines (mip bit positions) after IRQ_DELAY cycles
//   +0x08 IRQ_CLR     lower lines at once
//   +0x10 MARK        2k+1 starts, 2k+2 stops measurement window k (cycles, retired instructions)
//   +0x14 DBG_HALT    raise the debug halt request after <value> cycles
//   +0x18 SLEEP_CHECK with 1: fails the test unless sleep_o was high since the last SLEEP_CHECK
//   +0x1C EVENTS      event count of the open measurement window (for per-event figures)
class dl_core_env;

  localparam logic [31:0] CtrlBase = 32'h800F_F000;
  localparam logic [11:0] CtrlIrqDelay = 12'h000;
  localparam logic [11:0] CtrlIrqSet = 12'h004;
  localparam logic [11:0] CtrlIrqClr = 12'h008;
  localparam logic [11:0] CtrlMark = 12'h010;
  localparam logic [11:0] CtrlDbgHalt = 12'h014;
  localparam logic [11:0] CtrlSleepChk = 12'h018;

  virtual dl_core_tb_if          vif;
  dl_pkg::dl_cfg_t               core_cfg;
  dl_core_tb_cfg                 cfg;
  dl_common_tb_pkg::dl_tb_report report;
  dl_core_mem                    mem;
  dl_core_fetch_agent            fetch;
  dl_core_data_agent             data;
  dl_core_irq_agent              irq;
  dl_core_debug_agent            debug;
  dl_core_scoreboard             scoreboard;
  dl_core_tohost_monitor         tohost;
  dl_core_commit_monitor         commits;
  dl_core_backup_checker         backup;

  longint                        cycle;
  int unsigned                   irq_delay;
  longint                        debug_halt_at;
  bit                            slept;
  int unsigned                   sleep_cycles;
  int unsigned                   icache_flushes;
  bit                            prev_flush;
  bit                            prev_sleep;
  bit                            prev_wake;
  // control inputs driven by tests
  bit                            hold;
  bit                            clear;
  bit                            restore_valid;
  dl_pkg::dl_restore_t           restore;
  bit                            stop;

  function new(virtual dl_core_tb_if vif, dl_pkg::dl_cfg_t core_cfg, string test_name);
    string err;
    this.vif      = vif;
    this.core_cfg = core_cfg;
    cfg           = new();
    cfg.read_plusargs();
    void'($urandom(cfg.seed));
    report     = new({"dl_core_tb ", test_name, " ", cfg.name});
    mem        = new(dl_pkg::dl_spm_bytes(core_cfg));
    fetch      = new(vif, cfg, mem, report);
    data       = new(vif, cfg, mem, report);
    irq        = new(vif);
    debug      = new(vif, report);
    scoreboard = new(report, cfg.name);
    tohost     = new(cfg.tohost);
    commits    = new(vif, report, scoreboard, tohost, cfg.rtl_log, CtrlBase + CtrlMark);
    backup     = new(vif, report, commits, scoreboard, data);
    if (cfg.fabric_hex == "") report.error("no program: +fabric_hex missing");
    else begin
      mem.load_hex(cfg.fabric_hex, dl_core_mem::FabricBase, err);
      if (err != "") report.error(err);
    end
    if (cfg.spm_hex != "") begin
      mem.load_hex(cfg.spm_hex, dl_core_mem::SpmBase, err);
      if (err != "") report.error(err);
    end
    if (cfg.tohost == 0) report.error("no +tohost address");
    cycle          = 0;
    irq_delay      = 0;
    debug_halt_at  = -1;
    slept          = 1'b0;
    sleep_cycles   = 0;
    icache_flushes = 0;
    prev_flush     = 1'b0;
    prev_sleep     = 1'b0;
    prev_wake      = 1'b0;
    hold           = 1'b0;
    clear          = 1'b0;
    restore_valid  = 1'b0;
    restore        = '0;
    stop           = 1'b0;
  endfunction

  function void handle_ctrl();
    logic [11:0] offset;
    logic [31:0] value;
    while (data.ctrl_offset.size() > 0) begin
      offset = data.ctrl_offset.pop_front();
      value  = data.ctrl_data.pop_front();
      case (offset)
        CtrlIrqDelay: irq_delay = value;
        CtrlIrqSet: irq.set(value, cycle + irq_delay);
        CtrlIrqClr: irq.clear(value);
        CtrlDbgHalt: debug_halt_at = cycle + value;
        CtrlSleepChk: begin
          report.check(slept || (value == 0),
                       "SLEEP_CHECK: sleep_o was not high since the last check");
          slept = 1'b0;
        end
        default: ;
      endcase
    end
  endfunction

  function void drive_ctrl();
    vif.hold          = hold;
    vif.clear         = clear;
    vif.restore_valid = restore_valid;
    vif.restore       = restore;
  endfunction

  // One of the core's interrupt lines, in mip bit positions.
  function logic [31:0] random_irq_line();
    case ($urandom % 4)
      0: return 32'h8;
      1: return 32'h80;
      2: return 32'h800;
      default: return 32'h1 << (16 + ($urandom % 16));
    endcase
  endfunction

  // Reset for some cycles, fetch enable a few cycles after reset.
  task automatic apply_reset();
    vif.rst_ni       = 1'b0;
    vif.fetch_enable = 1'b0;
    vif.boot_addr    = dl_pkg::BootAddrDefault;
    vif.hart_id      = '0;
    drive_ctrl();
    irq.drive(0);
    debug.drive(0);
    vif.gnt_allow       = 1'b0;
    vif.fetch_req_ready = 1'b0;
    vif.fetch_rsp_valid = 1'b0;
    vif.fetch_rsp       = '0;
    vif.data_rsp_valid  = 1'b0;
    vif.data_rsp        = '0;
    repeat (5) @(negedge vif.clk_i);
    vif.rst_ni = 1'b1;
  endtask

  // One cycle of the clock loop.
  task automatic tick();
    @(negedge vif.clk_i);
    cycle++;
    if (cycle == 3) vif.fetch_enable = 1'b1;
    if ((debug_halt_at >= 0) && (cycle >= debug_halt_at)) begin
      debug.halt_req = 1'b1;
      debug_halt_at  = -1;
    end
    if ((cfg.irq_rate > 0) && (($urandom % 1000) < cfg.irq_rate)) begin
      irq.set(random_irq_line(), cycle);
    end
    drive_ctrl();
    fetch.drive(cycle);
    data.drive(cycle);
    irq.drive(cycle);
    debug.drive(cycle);
    #1;
    fetch.sample(cycle);
    data.sample(cycle);
    debug.sample(cycle);
    commits.sample(cycle);
    backup.sample(cycle);
    handle_ctrl();
    if (vif.sleep === 1'b1) begin
      slept = 1'b1;
      sleep_cycles++;
    end
    if (vif.icache_flush === 1'b1) begin
      if (prev_flush) report.error($sformatf("cycle %0d: icache_flush_o high two cycles", cycle));
      icache_flushes++;
    end
    prev_flush = vif.icache_flush === 1'b1;
    // a core leaves WFI sleep only with wake_o high (it may be clock-gated meanwhile)
    if (prev_sleep && (vif.sleep !== 1'b1) && !prev_wake && (vif.wake !== 1'b1) && vif.rst_ni &&
        !clear) begin
      report.error($sformatf("cycle %0d: sleep_o fell without wake_o", cycle));
    end
    prev_sleep = vif.sleep === 1'b1;
    prev_wake  = vif.wake === 1'b1;
  endtask

  // Runs the clock loop until the program exits, a test stops it, or the watchdog fires.
  task automatic run();
    fork
      forever tick();
    join_none
    while (!tohost.done && !stop && (cycle < cfg.max_cycles)) @(negedge vif.clk_i);
    // let the exit store settle and the last responses drain
    repeat (2) @(negedge vif.clk_i);
  endtask

  // Final checks and verdict; prints PASS or FAIL and ends the simulation.
  function void finish(bit expect_exit);
    if (expect_exit) begin
      if (!tohost.done) begin
        report.error($sformatf(
                     "watchdog: no exit after %0d cycles (%0d retired, last commit %s)",
                     cycle,
                     commits.retired,
                     (commits.last == null) ? "none" : commits.last.to_spike()
                     ));
      end else begin
        report.check(tohost.exit_code() == 0, $sformatf(
                     "program exited with code 0x%0h", tohost.exit_code()));
      end
    end
    // one icache_flush_o pulse per retired fence.i
    report.check(icache_flushes == commits.fence_i, $sformatf(
                 "%0d icache_flush_o pulses for %0d fence.i", icache_flushes, commits.fence_i));
    if ((cfg.irq_rate > 0) && scoreboard.enabled) begin
      report.check(scoreboard.skipped > 0, "random interrupts raised, none taken");
      $display("%s: %0d interrupts raised, %0d handler commits left out of the comparison",
               cfg.name, irq.raised, scoreboard.skipped);
    end
    scoreboard.final_check();
    commits.close();
    $display("%s: %0d cycles, %0d retired, %0d traps, %0d fetches (%0d killed), %0d data grants %s",
             cfg.name, cycle, commits.retired, commits.traps, fetch.accepted, fetch.killed,
             data.granted, $sformatf("(%0d cancelled)", data.cancelled));
    report.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  endfunction

endclass
