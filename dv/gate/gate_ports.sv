// gate_ports: prints the widths of dl_cluster_lint's ports and the bit positions of its control
// outputs at one preset (parameter Preset) as Verilog defines, for the gate-level bench
// tb_gate_x.v, which Icarus compiles without the SystemVerilog package. Run by make gate-x
// (syn/synth.mk), which writes its output to $(BUILD)/gate/gate_ports.vh.
`include "dl_typedef.svh"

// Prints `define <name> <lowest bit of field> for a packed struct type.
`define GATE_POS(name, typ, field) \
  begin typ v; v = '0; v.field = '1; \
    for (int i = 0; i < $bits(typ); i++) if (v[i]) begin \
      $display("`define %s %0d", name, i); break; end end

module gate_ports #(
  parameter  int unsigned     Preset = 1,
  localparam dl_pkg::dl_cfg_t Cfg    = dl_pkg::dl_cfg_preset(Preset)
);
  `DL_CLUSTER_TYPEDEFS(Cfg)
  initial begin
    $display("`define GATE_SLV_REQ_W %0d", $bits(dl_slv_req_t));
    $display("`define GATE_SLV_RESP_W %0d", $bits(dl_slv_resp_t));
    $display("`define GATE_MST_REQ_W %0d", $bits(dl_mst_req_t));
    $display("`define GATE_MST_RESP_W %0d", $bits(dl_mst_resp_t));
    $display("`define GATE_APB_REQ_W %0d", $bits(dl_apb_req_t));
    $display("`define GATE_APB_RESP_W %0d", $bits(dl_apb_resp_t));
    $display("`define GATE_IRQ_W %0d", Cfg.NumIrqLines);
    $display("`define GATE_SLOTS %0d", dl_pkg::dl_group_slots(Cfg));
    $display("`define GATE_FAULT_CODE_W %0d",
             dl_pkg::dl_group_slots(Cfg) * $bits(dl_pkg::dl_fault_e));
    `GATE_POS("GATE_SLV_AW_READY", dl_slv_resp_t, aw_ready)
    `GATE_POS("GATE_SLV_AR_READY", dl_slv_resp_t, ar_ready)
    `GATE_POS("GATE_SLV_W_READY", dl_slv_resp_t, w_ready)
    `GATE_POS("GATE_SLV_B_VALID", dl_slv_resp_t, b_valid)
    `GATE_POS("GATE_SLV_R_VALID", dl_slv_resp_t, r_valid)
    `GATE_POS("GATE_MST_AW_VALID", dl_mst_req_t, aw_valid)
    `GATE_POS("GATE_MST_W_VALID", dl_mst_req_t, w_valid)
    `GATE_POS("GATE_MST_B_READY", dl_mst_req_t, b_ready)
    `GATE_POS("GATE_MST_AR_VALID", dl_mst_req_t, ar_valid)
    `GATE_POS("GATE_MST_R_READY", dl_mst_req_t, r_ready)
    `GATE_POS("GATE_APB_PREADY", dl_apb_resp_t, pready)
    `GATE_POS("GATE_APB_PSLVERR", dl_apb_resp_t, pslverr)
    $finish;
  end
endmodule
