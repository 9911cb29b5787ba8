// tb_dma: unit test bench of the DMA engine (dl_dma) at one preset, clk_core 2.5 ns. Each
// channel's fabric burst source is served by an AXI memory agent (all on one memory image) and
// watched by the AXI master checker; the DMA word ports by the scratchpad port model (grant =
// request AND the model's random allow); the register target by the register driver. The test
// (+test=<name>) runs from dma_tb_pkg with the C++ DMA model over DPI and ends the simulation
// with PASS or FAIL and the exit code.
`include "dl_typedef.svh"

module tb_dma #(
  parameter int unsigned Preset = 0
);
  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  localparam int unsigned Channels = Cfg.DmaChannels;
  localparam int unsigned Ports = Cfg.DmaWordPorts;
  `DL_CLUSTER_TYPEDEFS(Cfg)

  logic clk;
  initial clk = 1'b0;
  always #1.25 clk = !clk;

  dma_ctrl_if ctrl (.clk_i(clk));
  dma_spm_if spm (
    .clk_i (clk),
    .rst_ni(ctrl.rst_n)
  );
  dma_reg_if regs (
    .clk_i (clk),
    .rst_ni(ctrl.rst_n)
  );
  dl_axi_if axi[Channels] (
    .clk_i (clk),
    .rst_ni(ctrl.rst_n)
  );

  dl_src_req_t  [Channels-1:0] fab_req;
  dl_src_resp_t [Channels-1:0] fab_rsp;
  logic         [Channels-1:0] axi_idle;
  logic         [Channels-1:0] event_pulse;
  logic                        irq_host;

  dl_dma #(
    .Cfg       (Cfg),
    .src_req_t (dl_src_req_t),
    .src_resp_t(dl_src_resp_t),
    .spm_req_t (dl_pkg::dl_spm_req_t),
    .spm_rsp_t (dl_pkg::dl_spm_rsp_t),
    .reg_req_t (dl_pkg::dl_reg_req_t),
    .reg_rsp_t (dl_pkg::dl_reg_rsp_t)
  ) u_dut (
    .clk_i              (clk),
    .rst_ni             (ctrl.rst_n),
    .reg_req_valid_i    (regs.req_valid),
    .reg_req_ready_o    (regs.req_ready),
    .reg_req_i          (regs.req),
    .reg_rsp_valid_o    (regs.rsp_valid),
    .reg_rsp_ready_i    (regs.rsp_ready),
    .reg_rsp_o          (regs.rsp),
    .fabric_upper_bits_i(ctrl.upper_bits),
    .fab_req_o          (fab_req),
    .fab_rsp_i          (fab_rsp),
    .spm_req_valid_o    (spm.req_valid[Ports-1:0]),
    .spm_req_o          (spm.req[Ports-1:0]),
    .spm_gnt_i          (spm.gnt[Ports-1:0]),
    .spm_cancel_o       (spm.cancel[Ports-1:0]),
    .spm_rsp_valid_i    (spm.rsp_valid[Ports-1:0]),
    .spm_rsp_i          (spm.rsp[Ports-1:0]),
    .event_o            (event_pulse),
    .irq_host_o         (irq_host)
  );

  // unused port positions of the interface stay idle
  if (Ports < dma_tb_pkg::MaxSpmPorts) begin : gen_spm_unused
    assign spm.req_valid[dma_tb_pkg::MaxSpmPorts-1:Ports] = '0;
    assign spm.req[dma_tb_pkg::MaxSpmPorts-1:Ports]       = '0;
    assign spm.cancel[dma_tb_pkg::MaxSpmPorts-1:Ports]    = '0;
  end

  always_comb begin
    ctrl.event_pulse = '0;
    ctrl.event_pulse[Channels-1:0] = event_pulse;
  end
  assign ctrl.irq_host = irq_host;

  for (genvar ch = 0; ch < Channels; ch++) begin : gen_chan
    dl_axi_tb_bridge #(
      .req_t (dl_src_req_t),
      .resp_t(dl_src_resp_t)
    ) u_bridge (
      .req_i (fab_req[ch]),
      .resp_o(fab_rsp[ch]),
      .bus   (axi[ch])
    );

    dl_axi_master_checker #(
      .req_t (dl_src_req_t),
      .resp_t(dl_src_resp_t)
    ) u_axi_check (
      .clk_i (clk),
      .rst_ni(ctrl.rst_n),
      .req_i (fab_req[ch]),
      .resp_i(fab_rsp[ch]),
      .idle_o(axi_idle[ch])
    );
  end

  // Scratchpad responses exactly one cycle after each grant (the port model's side, checked
  // here so that a model fault cannot hide a design fault).
  for (genvar p = 0; p < Ports; p++) begin : gen_spm_check
    assert property (@(posedge clk) disable iff (!ctrl.rst_n) spm.rsp_valid[p] == $past(spm.gnt[p]))
    else $error("tb_dma: port %0d response not one cycle after its grant", p);
    // DMA document, Scratchpad port rules: an ungranted request stays, with its payload.
    assert property (@(posedge clk) disable iff (!ctrl.rst_n)
                     spm.req_valid[p] && !spm.gnt[p] |=> spm.req_valid[p] && $stable(spm.req[p]))
    else $error("tb_dma: port %0d request changed or withdrawn before its grant", p);
  end

  // The interface array is indexed by a constant in each generate branch.
  for (genvar ch = 0; ch < Channels; ch++) begin : gen_vif
    initial dma_tb_pkg::dma_vifs::axi[ch] = axi[ch];
  end

  initial begin
    dma_tb_pkg::dma_cfg cfg;
    dma_tb_pkg::dma_env env;
    #0.1;
    cfg = new(Cfg, Preset);
    cfg.read_test();
    dma_tb_pkg::dma_configure(cfg);
    cfg.read_knobs();
    env = new(cfg, ctrl, spm, regs);
    dma_tb_pkg::dma_run(env);
  end
endmodule
