// tb_debug_unit: unit bench of the debug module (dl_debug) at the preset Preset: the APB agent
// on clk_fabric, the hart, register-port and bus-target models on clk_core (du_if), and the
// test (du_test) against the module's model. +ops=<n> random operations after the directed
// steps, +seed=<n>.
`include "dl_typedef.svh"
module tb_debug_unit #(
  parameter int unsigned Preset = 1
);
  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned SpmBytes = dl_pkg::dl_spm_bytes(Cfg);
  `DL_CLUSTER_TYPEDEFS(Cfg)

  logic clk_core;
  logic clk_fabric;
  logic rst_n;

  initial begin
    clk_core = 1'b0;
    forever #1.25 clk_core = !clk_core;
  end
  initial begin
    clk_fabric = 1'b0;
    forever #1.0 clk_fabric = !clk_fabric;
  end

  dl_apb_if apb_bus (
    .clk_i (clk_fabric),
    .rst_ni(rst_n)
  );
  du_if #(
    .NumCores(NumCores)
  ) bus (
    .clk_i (clk_core),
    .rst_ni(rst_n)
  );

  dl_apb_req_t                            apb_req;
  dl_apb_resp_t                           apb_resp;
  dl_pkg::dl_dbg_reg_req_t [NumCores-1:0] dbg_req;
  dl_pkg::dl_dbg_reg_rsp_t [NumCores-1:0] dbg_rsp;

  assign apb_req.paddr   = apb_bus.paddr;
  assign apb_req.pprot   = apb_bus.pprot;
  assign apb_req.psel    = apb_bus.psel;
  assign apb_req.penable = apb_bus.penable;
  assign apb_req.pwrite  = apb_bus.pwrite;
  assign apb_req.pwdata  = apb_bus.pwdata;
  assign apb_req.pstrb   = apb_bus.pstrb;
  assign apb_bus.pready  = apb_resp.pready;
  assign apb_bus.prdata  = apb_resp.prdata;
  assign apb_bus.pslverr = apb_resp.pslverr;

  for (genvar h = 0; h < NumCores; h++) begin : gen_slot
    assign bus.dbg_req[h] = dbg_req[h];
    assign dbg_rsp[h]     = bus.dbg_rsp[h];
  end

  dl_debug #(
    .Cfg       (Cfg),
    .apb_req_t (dl_apb_req_t),
    .apb_resp_t(dl_apb_resp_t)
  ) u_dut (
    .clk_fabric_i       (clk_fabric),
    .rst_fabric_ni      (rst_n),
    .apb_req_i          (apb_req),
    .apb_resp_o         (apb_resp),
    .clk_i              (clk_core),
    .rst_ni             (rst_n),
    .core_helper_i      (bus.core_helper),
    .core_held_i        (bus.core_held),
    .halted_i           (bus.halted),
    .halt_req_o         (bus.halt_req),
    .resume_req_o       (bus.resume_req),
    .dbg_reg_req_valid_o(bus.dbg_req_valid),
    .dbg_reg_req_o      (dbg_req),
    .dbg_reg_req_ready_i(bus.dbg_req_ready),
    .dbg_reg_rsp_valid_i(bus.dbg_rsp_valid),
    .dbg_reg_rsp_i      (dbg_rsp),
    .spm_req_valid_o    (bus.spm_req_valid),
    .spm_req_o          (bus.spm_req),
    .spm_gnt_i          (bus.spm_gnt),
    .spm_rsp_valid_i    (bus.spm_rsp_valid),
    .spm_rsp_i          (bus.spm_rsp),
    .reg_req_valid_o    (bus.reg_req_valid),
    .reg_req_o          (bus.reg_req),
    .reg_req_page_o     (bus.reg_req_page),
    .reg_req_ready_i    (bus.reg_req_ready),
    .reg_rsp_valid_i    (bus.reg_rsp_valid),
    .reg_rsp_i          (bus.reg_rsp),
    .fab_req_valid_o    (bus.fab_req_valid),
    .fab_req_o          (bus.fab_req),
    .fab_gnt_i          (bus.fab_gnt),
    .fab_rsp_valid_i    (bus.fab_rsp_valid),
    .fab_rsp_i          (bus.fab_rsp)
  );

  initial begin
    du_tb_pkg::du_harts #(NumCores)    harts;
    du_tb_pkg::du_bus                  targets;
    du_tb_pkg::du_view #(NumCores)     view;
    du_tb_pkg::du_debugger #(NumCores) dbg;
    du_tb_pkg::du_test #(NumCores)     test;
    int unsigned                       seed;
    int unsigned                       ops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 40;
    void'($urandom(seed));
    harts   = new(bus);
    targets = new(bus, SpmBytes);
    view    = new(bus, harts, targets);
    dbg     = new(apb_bus, bus, view, SpmBytes);
    test    = new(bus, harts, targets, dbg, SpmBytes);
    rst_n   = 1'b0;
    fork
      harts.run();
      targets.run();
    join_none
    dbg.start();
    repeat (10) @(negedge clk_core);
    rst_n = 1'b1;
    repeat (10) @(negedge clk_core);
    test.run(ops);
    $display("debug unit: %0d reads, %0d writes, %0d commands", dbg.reads, dbg.writes,
             dbg.model.commands);
    $display("debug unit: %0d register accesses, %0d halts, %0d resumes; bus %0d/%0d/%0d",
             harts.accesses, harts.halts, harts.resumes, targets.accesses[0], targets.accesses[1],
             targets.accesses[2]);
    // the steps reached every port
    dbg.rpt.check((harts.accesses != 0) && (harts.halts != 0) && (harts.resumes != 0),
                  "no register access, halt or resume reached the harts");
    foreach (targets.accesses[p]) begin
      dbg.rpt.check(targets.accesses[p] != 0, $sformatf("no access on bus path %0d", p));
    end
    harts.rpt.summary();
    targets.rpt.summary();
    view.rpt.summary();
    dbg.rpt.summary();
    dbg.apb.rpt.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  end

  initial begin
    #2ms;
    dl_common_tb_pkg::dl_tb_report::timeout("debug unit test did not finish");
  end
endmodule
