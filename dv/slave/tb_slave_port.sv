// tb_slave_port: test bench of the AXI4 slave port dl_fabric_slv. The AXI master agent drives
// the port in clk_fabric; in clk_core the two lanes go to the lane model or to a real dl_spm
// (+use_spm=1, the lanes on its last two ports, the other ports idle), the register path to
// the register model and the work-queue push port to the push model. Clock periods from +core_ps and +fab_ps (400 and 500 MHz by default).
// The test (+test=random or perf) and its knobs come from plusargs (slv_cfg); a watchdog ends
// a run that does not finish.
`include "dl_typedef.svh"

module tb_slave_port #(
  parameter int unsigned Preset        = 0,
  parameter logic [15:0] PagePresent   = 16'h01FF,  // register pages with a target
  parameter bit          WqPushPresent = 1'b1       // the work-queue push page, as in dl_cluster
);
  localparam dl_pkg::dl_cfg_t Cfg      = dl_pkg::dl_cfg_preset(Preset);
  localparam int unsigned     NumPorts = dl_pkg::dl_spm_ports(Cfg);
  `DL_CLUSTER_TYPEDEFS(Cfg)

  logic    clk_core;
  logic    clk_fab;
  realtime core_half;
  realtime fab_half;

  slv_core_if cif (.clk_i(clk_core));
  dl_axi_if axi (
    .clk_i (clk_fab),
    .rst_ni(cif.rst_fab_n)
  );

  initial begin
    int unsigned core_ps;
    int unsigned fab_ps;
    core_ps = 2500;
    fab_ps  = 2000;
    void'($value$plusargs("core_ps=%d", core_ps));
    void'($value$plusargs("fab_ps=%d", fab_ps));
    core_half = real'(core_ps) / 2000.0;
    fab_half  = real'(fab_ps) / 2000.0;
    clk_core  = 1'b0;
    clk_fab   = 1'b0;
  end
  always #(core_half) clk_core = !clk_core;
  always #(fab_half) clk_fab = !clk_fab;

  // ---------------------------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------------------------

  dl_slv_req_t  slv_req;
  dl_slv_resp_t slv_resp;

  dl_axi_master_bridge #(
    .req_t (dl_slv_req_t),
    .resp_t(dl_slv_resp_t)
  ) u_bridge (
    .bus   (axi),
    .req_o (slv_req),
    .resp_i(slv_resp)
  );

  logic     [NumPorts-1:0]     spm_req_valid;
  dl_pkg::dl_spm_req_t [NumPorts-1:0] spm_req;
  logic     [NumPorts-1:0]     spm_gnt;
  logic     [NumPorts-1:0]     spm_cancel;
  logic     [NumPorts-1:0]     spm_rsp_valid;
  dl_pkg::dl_spm_rsp_t [NumPorts-1:0] spm_rsp;

  assign cif.lane_gnt       = cif.use_spm ? spm_gnt[NumPorts-1-:2]
                                          : (cif.lane_req_valid & cif.model_gnt_en);
  assign cif.lane_rsp_valid = cif.use_spm ? spm_rsp_valid[NumPorts-1-:2] : cif.model_rsp_valid;
  assign cif.lane_rsp       = cif.use_spm ? spm_rsp[NumPorts-1-:2] : cif.model_rsp;

  dl_fabric_slv #(
    .Cfg       (Cfg),
    .aw_chan_t (dl_slv_aw_chan_t),
    .w_chan_t  (dl_slv_w_chan_t),
    .b_chan_t  (dl_slv_b_chan_t),
    .ar_chan_t (dl_slv_ar_chan_t),
    .r_chan_t  (dl_slv_r_chan_t),
    .slv_req_t (dl_slv_req_t),
    .slv_resp_t(dl_slv_resp_t),
    .PagePresent(PagePresent),
    .WqPushPresent(WqPushPresent)
  ) u_dut (
    .clk_fabric_i     (clk_fab),
    .rst_fabric_ni    (cif.rst_fab_n),
    .slv_req_i        (slv_req),
    .slv_resp_o       (slv_resp),
    .clk_i            (clk_core),
    .rst_ni           (cif.rst_n),
    .axqos_class_map_i(cif.axqos_map),
    .lane_req_valid_o (cif.lane_req_valid),
    .lane_req_o       (cif.lane_req),
    .lane_gnt_i       (cif.lane_gnt),
    .lane_cancel_o    (cif.lane_cancel),
    .lane_rsp_valid_i (cif.lane_rsp_valid),
    .lane_rsp_i       (cif.lane_rsp),
    .reg_req_valid_o  (cif.reg_req_valid),
    .reg_req_o        (cif.reg_req),
    .reg_req_page_o   (cif.reg_req_page),
    .reg_req_ready_i  (cif.reg_req_ready),
    .reg_rsp_valid_i    (cif.reg_rsp_valid),
    .reg_rsp_i          (cif.reg_rsp),
    .wq_push_valid_o    (cif.push_valid),
    .wq_push_o          (cif.push),
    .wq_push_ready_i    (cif.push_ready),
    .wq_push_rsp_valid_i(cif.push_rsp_valid),
    .wq_push_rsp_err_i  (cif.push_rsp_err)
  );

  // The real scratchpad on the lanes (+use_spm=1): slave lanes are its last two ports.
  always_comb begin
    spm_req_valid             = '0;
    spm_req                   = '0;
    spm_cancel                = '0;
    spm_req_valid[NumPorts-1-:2] = cif.use_spm ? cif.lane_req_valid : 2'b00;
    spm_req[NumPorts-1-:2]    = cif.lane_req;
    spm_cancel[NumPorts-1-:2] = cif.lane_cancel;
  end

  logic [dl_pkg::MaxClasses-1:0][7:0] class_weight;
  assign class_weight = {8'd1, 8'd1, 8'd1, 8'd1};

  dl_spm #(
    .Cfg(Cfg)
  ) u_spm (
    .clk_i            (clk_core),
    .rst_ni           (cif.rst_n),
    .req_valid_i      (spm_req_valid),
    .req_i            (spm_req),
    .gnt_o            (spm_gnt),
    .cancel_i         (spm_cancel),
    .rsp_valid_o      (spm_rsp_valid),
    .rsp_o            (spm_rsp),
    .resv_clear_i     ('0),
    .class_weight_i   (class_weight),
    .urgent_limit_i   (8'd4),
    .aging_threshold_i(8'd64),
    .reg_req_valid_i  (1'b0),
    .reg_req_ready_o  (),
    .reg_req_i        ('0),
    .reg_rsp_valid_o  (),
    .reg_rsp_ready_i  (1'b1),
    .reg_rsp_o        ()
  );

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------

  initial begin
    slv_tb_pkg::slv_cfg         tcfg;
    slv_tb_pkg::slv_env         env;
    slv_tb_pkg::slv_test_random t_random;
    slv_tb_pkg::slv_test_perf   t_perf;
    string                      banner;
    tcfg = new(Cfg);
    void'($urandom(tcfg.seed));
    banner = {"tb_slave_port: Preset %0d, PagePresent %h, push page %0d, test %s, seed %0d, ",
              "clk_core %0d ps, clk_fabric %0d ps%s"};
    $display($sformatf(banner, Preset, PagePresent, WqPushPresent, tcfg.test, tcfg.seed,
                       tcfg.core_ps, tcfg.fab_ps,
                       tcfg.use_spm ? ", lanes on dl_spm" : ", lanes on the lane model"));
    env = new(tcfg, axi, cif, PagePresent, WqPushPresent);
    env.start();
    fork
      begin
        #(tcfg.watchdog_ns * 1.0);
        dl_common_tb_pkg::dl_tb_report::timeout($sformatf("test not finished after %0d ns",
                                                          tcfg.watchdog_ns));
      end
    join_none
    case (tcfg.test)
      "random": begin
        t_random = new(env);
        t_random.run();
      end
      "perf": begin
        t_perf = new(env);
        t_perf.run();
      end
      default: env.sb.rpt.error({"unknown test ", tcfg.test});
    endcase
    dl_common_tb_pkg::dl_tb_report::finish_all();
  end
endmodule
