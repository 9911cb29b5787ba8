// tb_fpu: unit test bench of the floating-point unit (dl_fpu) at one preset, clk_core 2.5 ns.
// The test (+test=<name>) runs from fpu_tb_pkg with the reference (fpu_ref.c) over DPI and ends
// the simulation with PASS or FAIL and the exit code. The unit's own assertions are on.
module tb_fpu #(
  parameter int unsigned Preset = 0
);
  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);

  logic clk;
  initial clk = 1'b0;
  always #1.25 clk = !clk;

  fpu_if bus (.clk_i(clk));

  dl_fpu #(
    .Cfg  (Cfg),
    .req_t(dl_fpu_pkg::dl_fpu_req_t),
    .rsp_t(dl_fpu_pkg::dl_fpu_rsp_t)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (bus.rst_n),
    .req_valid_i(bus.req_valid),
    .req_i      (bus.req),
    .req_ready_o(bus.req_ready),
    .rsp_valid_o(bus.rsp_valid),
    .rsp_o      (bus.rsp),
    .rsp_ready_i(bus.rsp_ready),
    .flush_i    (bus.flush),
    .busy_o     (bus.busy)
  );

  initial fpu_tb_pkg::fpu_run(bus);
endmodule
