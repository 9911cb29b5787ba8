// tb_wq_unit: register bench of the work-queue dispatcher (dl_wq) at the preset Preset: the
// register target port and the push port driven by wq_test against wq_model, one operation at a
// time, every pop a try-pop; withdraw is idle. +ops=<n> random operations after the directed
// ones, +seed=<n>.
module tb_wq_unit #(
  parameter int unsigned Preset = 1
);
  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  localparam int unsigned NumSrcs = dl_pkg::dl_reg_srcs(Cfg);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  wq_if #(
    .NumQueues(Cfg.NumQueues)
  ) bus (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  logic [NumSrcs-1:0] park;

  dl_wq #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .reg_req_valid_i (bus.req_valid),
    .reg_req_ready_o (bus.req_ready),
    .reg_req_i       (bus.req),
    .reg_req_alias_i (bus.req_alias),
    .reg_rsp_valid_o (bus.rsp_valid),
    .reg_rsp_ready_i (bus.rsp_ready),
    .reg_rsp_o       (bus.rsp),
    .withdraw_i      ('0),
    .park_o          (park),
    .push_valid_i    (bus.push_valid),
    .push_i          (bus.push),
    .push_ready_o    (bus.push_ready),
    .push_rsp_valid_o(bus.push_rsp_valid),
    .push_rsp_err_o  (bus.push_rsp_err),
    .event_o         (bus.event_line),
    .irq_host_o      (bus.irq_host)
  );

  initial begin
    wq_tb_pkg::wq_test #(
      .NumQueues (Cfg.NumQueues),
      .QueueDepth(Cfg.QueueDepth),
      .NumClasses(Cfg.NumClasses),
      .NumCores  (Cfg.NumCores)
    ) test;
    int unsigned seed;
    int unsigned ops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 400;
    void'($urandom(seed));
    test  = new(bus);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    fork
      test.count_events();
    join_none
    test.run(ops);
    test.rpt.check(park == '0, "a parked pop, though every pop was a try-pop");
    test.rpt.check((test.model.takes != 0) && (test.drops != 0) && (test.pushes != test.drops),
                   "the run stored, dropped or popped no descriptor");
    $display("wq unit: %0d accesses (%0d answered err), %0d pushes (%0d dropped), %0d pops",
             test.accesses, test.errs, test.pushes, test.drops, test.model.takes);
    test.rpt.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  end

  initial begin
    #1ms;
    dl_common_tb_pkg::dl_tb_report::timeout("work-queue unit test did not finish");
  end
endmodule
