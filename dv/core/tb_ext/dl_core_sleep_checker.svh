// dl_core_sleep_checker: checks sleep_o and wake_o every cycle against the interface
// specification (doc/interfaces.rst, section Core; the core document, WFI):
//   - while sleep_o is high, wake_o equals "an enabled interrupt is pending (the irq_i lines in
//     their mip positions and mie, whatever mstatus.MIE) or a debug halt request is pending";
//     mie is the CSR state reported on backup_o in that cycle (the register's value now);
//   - while sleep_o is high and wake_o low (the cycles in which the cluster gates the clock):
//     no commit, no fetch or data request valid, no fetch or data response delivered (it would
//     be lost with the clock gated);
//   - a core that is woken (wake_o high while sleep_o is high) leaves sleep within 3 cycles.
// Counts sleep episodes and gated cycles for the tests.
class dl_core_sleep_checker;

  localparam int unsigned WakeLimit = 3;

  virtual dl_core_tb_if                 vif;
  dl_common_tb_pkg::dl_tb_report        report;
  dl_core_commit_monitor                commits;
  logic                          [31:0] mie;
  bit                                   mie_known;
  bit                                   prev_sleep;
  int unsigned                          woken_for;
  int unsigned                          episodes;
  int unsigned                          gated_cycles;

  function new(virtual dl_core_tb_if vif, dl_common_tb_pkg::dl_tb_report report,
               dl_core_commit_monitor commits);
    this.vif     = vif;
    this.report  = report;
    this.commits = commits;
    mie_known    = 1'b0;
    prev_sleep   = 1'b0;
    woken_for    = 0;
    episodes     = 0;
    gated_cycles = 0;
  endfunction

  function logic [31:0] irq_bits();
    return {
      vif.irq.platform, 4'b0, vif.irq.external, 3'b0, vif.irq.timer, 3'b0, vif.irq.software, 3'b0
    };
  endfunction

  function void sample (longint cycle);
    bit sleep;
    bit wake;
    bit want;
    if (vif.rst_ni !== 1'b1) begin
      mie_known = 1'b0;
      return;
    end
    sleep = vif.sleep === 1'b1;
    wake  = vif.wake === 1'b1;
    if (sleep && !prev_sleep) episodes++;
    mie       = vif.backup.csr.mie;
    mie_known = !$isunknown(mie);
    if (sleep && mie_known) begin
      want = ((irq_bits() & mie) != 0) || (vif.debug_halt_req === 1'b1);
      report.check(wake == want, $sformatf(
                   "cycle %0d: asleep, wake_o %b, expected %b (lines %h, mie %h, halt request %b)",
                   cycle,
                   wake,
                   want,
                   irq_bits(),
                   mie,
                   vif.debug_halt_req
                   ));
    end
    if (sleep && !wake) begin
      gated_cycles++;
      report.check(commits.this_cycle.size() == 0, $sformatf("cycle %0d: commit while asleep", cycle
                   ));
      report.check((vif.fetch_req_valid !== 1'b1) && (vif.data_req_valid !== 1'b1), $sformatf(
                   "cycle %0d: request while asleep (fetch %b, data %b)",
                   cycle,
                   vif.fetch_req_valid,
                   vif.data_req_valid
                   ));
      report.check((vif.fetch_rsp_valid !== 1'b1) && (vif.data_rsp_valid !== 1'b1), $sformatf(
                   "cycle %0d: response delivered while asleep (fetch %b, data %b): requested %s",
                   cycle,
                   vif.fetch_rsp_valid,
                   vif.data_rsp_valid,
                   "before sleep_o rose"
                   ));
    end
    if (sleep && wake) begin
      woken_for++;
      if (woken_for == WakeLimit + 1) begin
        report.error($sformatf(
                     "cycle %0d: wake_o high for %0d cycles, still asleep", cycle, WakeLimit));
      end
    end else begin
      woken_for = 0;
    end
    prev_sleep = sleep;
  endfunction

endclass
