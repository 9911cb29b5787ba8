// tb_core_frontend: top of the dl_core_frontend unit test. Preset selects the configuration;
// plusargs select the test's knobs (fe_cfg). Cycle watchdog in the environment and here.
module tb_core_frontend #(
  parameter int unsigned Preset = 0
);
  import fe_tb_pkg::*;

  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);

  logic clk = 1'b0;
  always #5 clk = !clk;

  fe_if vif (.clk(clk));

  dl_core_frontend #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (vif.rst_n),
    .clear_i          (vif.clear),
    .hold_i           (vif.hold),
    .fetch_enable_i   (vif.fetch_enable),
    .boot_addr_i      (vif.boot_addr),
    .fetch_req_valid_o(vif.req_valid),
    .fetch_req_o      (vif.req),
    .fetch_req_ready_i(vif.req_ready),
    .fetch_kill_o     (vif.kill),
    .fetch_rsp_valid_i(vif.rsp_valid),
    .fetch_rsp_i      (vif.rsp),
    .instr_o          (vif.instr),
    .issue_i          (vif.issue),
    .issue_stall_i    (1'b0),
    .redirect_i       (vif.redirect),
    .bp_update_i      (vif.bp_update)
  );

  initial begin
    fe_cfg cfg;
    fe_env env;
    int unsigned seed;
    cfg = new();
    cfg.from_plusargs();
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end
    $display("%s: Preset %0d", cfg.name, Preset);
    env = new(vif, cfg);
    env.run();
  end

  // Hard limit in simulated time, beyond the environment's own watchdog.
  initial begin
    #(64'd10 * 64'd5_000_000);
    $display("FAIL: simulation time limit");
    $fatal(1);
  end
endmodule
