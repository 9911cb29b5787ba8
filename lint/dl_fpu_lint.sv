// dl_fpu_lint: lint and elaboration top for dl_fpu at one shipped configuration, with the
// request and response structs of dl_fpu_pkg. Every port of the unit is a port of the wrapper.
// No logic, no latency.
module dl_fpu_lint #(
  parameter int unsigned Preset = 0
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    req_valid_i,
  input  dl_fpu_pkg::dl_fpu_req_t req_i,
  output logic                    req_ready_o,
  output logic                    rsp_valid_o,
  output dl_fpu_pkg::dl_fpu_rsp_t rsp_o,
  input  logic                    rsp_ready_i,
  input  logic                    flush_i,
  output logic                    busy_o
);

  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_fpu_lint: invalid configuration");
  end

  dl_fpu #(
    .Cfg  (Cfg),
    .req_t(dl_fpu_pkg::dl_fpu_req_t),
    .rsp_t(dl_fpu_pkg::dl_fpu_rsp_t)
  ) i_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_i      (req_i),
    .req_ready_o(req_ready_o),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o      (rsp_o),
    .rsp_ready_i(rsp_ready_i),
    .flush_i    (flush_i),
    .busy_o     (busy_o)
  );

endmodule
