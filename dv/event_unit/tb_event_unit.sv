// tb_event_unit: register bench of the event unit (dl_event) at the preset Preset: the event
// page's target port driven by ev_test against ev_model, random event-line pulses, the
// interrupt outputs compared when the unit is quiet. The interrupt controller's page, the
// external lines, the helper and recovery interrupts, withdraw and the group state are idle.
// +ops=<n> random accesses after the directed ones, +seed=<n>.
module tb_event_unit #(
  parameter int unsigned Preset = 1
);
  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumSrcs = dl_pkg::dl_reg_srcs(Cfg);
  localparam int unsigned GroupSlots = dl_pkg::dl_group_slots(Cfg);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  ev_if #(
    .NumCores   (NumCores),
    .DmaChannels(Cfg.DmaChannels),
    .NumQueues  (Cfg.NumQueues),
    .GroupSlots (GroupSlots)
  ) bus (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  logic                [NumSrcs-1:0] park;
  logic                              ic_req_ready;
  logic                              ic_rsp_valid;
  dl_pkg::dl_reg_rsp_t               ic_rsp;

  dl_event #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .ev_req_valid_i   (bus.req_valid),
    .ev_req_ready_o   (bus.req_ready),
    .ev_req_i         (bus.req),
    .ev_req_alias_i   (bus.req_alias),
    .ev_rsp_valid_o   (bus.rsp_valid),
    .ev_rsp_ready_i   (bus.rsp_ready),
    .ev_rsp_o         (bus.rsp),
    .ic_req_valid_i   (1'b0),
    .ic_req_ready_o   (ic_req_ready),
    .ic_req_i         ('0),
    .ic_req_alias_i   (1'b0),
    .ic_rsp_valid_o   (ic_rsp_valid),
    .ic_rsp_ready_i   (1'b1),
    .ic_rsp_o         (ic_rsp),
    .park_o           (park),
    .withdraw_i       ('0),
    .core_helper_i    ('0),
    .irq_i            ('0),
    .helper_irq_i     ('0),
    .sw_recovery_irq_i('0),
    .dma_event_i      (bus.dma_event),
    .wq_event_i       (bus.wq_event),
    .group_event_i    (bus.group_event),
    .irq_o            (bus.irq),
    .irq_host_o       (bus.irq_host)
  );

  initial begin
    ev_tb_pkg::ev_test #(
      .NumCores   (NumCores),
      .NumBarriers(Cfg.NumBarriers),
      .DmaChannels(Cfg.DmaChannels),
      .NumQueues  (Cfg.NumQueues),
      .GroupSlots (GroupSlots)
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
    test.run(ops);
    test.rpt.check(park == '0, "a parked read, though every read was non-blocking");
    test.rpt.check(!ic_rsp_valid, "a response from the idle interrupt-controller page");
    $display("event unit: %0d accesses (%0d answered err), %0d pulses, %0d interrupt checks",
             test.accesses, test.errs, test.pulses, test.irq_checks);
    test.rpt.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  end

  initial begin
    #1ms;
    dl_common_tb_pkg::dl_tb_report::timeout("event unit test did not finish");
  end
endmodule
