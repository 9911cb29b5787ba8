// dl_core_rvc_expand_lint: lint and elaboration top for dl_core_rvc_expand at one shipped
// configuration.
// The unit has no configuration parameter; Preset only selects the checked configuration.
// Every port of the unit is a port of the wrapper. No logic, no latency.
module dl_core_rvc_expand_lint #(
  parameter int unsigned Preset = 0
) (
  input  logic [15:0] instr_i,
  output logic [31:0] instr_o,
  output logic        illegal_o
);

  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_rvc_expand_lint: invalid configuration");
  end

  dl_core_rvc_expand i_dut (
    .instr_i  (instr_i),
    .instr_o  (instr_o),
    .illegal_o(illegal_o)
  );

endmodule
