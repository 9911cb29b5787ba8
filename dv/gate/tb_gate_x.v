// tb_gate_x: start from X of the synthesized cluster netlist (dl_cluster_lint at board-mgmt) in
// Icarus, with the ASAP7 cell models and the memory macros' models. Every flip-flop and memory
// starts unknown; reset is held for RESET_CYCLES core cycles from time 0 with every input idle
// (zero), then released. The control outputs (fault valid and code, host interrupt, the AXI
// slave's readys and response valids, the AXI master's valids and response readys, the APB
// ready and error) must be known on every clk_core edge from the last cycle of reset to
// CHECK_CYCLES cycles after it; prints PASS or the unknown bits with FAIL. Port widths and bit
// positions come from gate_ports.vh (written by gate_ports.sv; make gate-x).
`timescale 1ns / 1ps
`include "gate_ports.vh"

module tb_gate_x;
  parameter integer RESET_CYCLES = 8;
  parameter integer CHECK_CYCLES = 64;

  reg clk_core = 1'b0, clk_fabric = 1'b0, rst_n = 1'b0;
  always #1.25 clk_core = ~clk_core;    // 400 MHz
  always #1.0 clk_fabric = ~clk_fabric;  // 500 MHz

  wire [`GATE_SLV_RESP_W-1:0] slv_resp;
  wire [`GATE_MST_REQ_W-1:0] mst_req;
  wire [`GATE_APB_RESP_W-1:0] apb_resp;
  wire [`GATE_SLOTS-1:0] fault_valid;
  wire [`GATE_FAULT_CODE_W-1:0] fault_code;
  wire irq_host;

  dl_cluster_lint u_dut (
    .clk_core_i(clk_core), .clk_fabric_i(clk_fabric), .rst_ni(rst_n), .test_mode_i(1'b0),
    .slv_req_i({`GATE_SLV_REQ_W{1'b0}}), .slv_resp_o(slv_resp),
    .mst_req_o(mst_req), .mst_resp_i({`GATE_MST_RESP_W{1'b0}}),
    .apb_req_i({`GATE_APB_REQ_W{1'b0}}), .apb_resp_o(apb_resp),
    .irq_i({`GATE_IRQ_W{1'b0}}), .fault_valid_o(fault_valid), .fault_code_o(fault_code),
    .irq_host_o(irq_host)
  );

  wire [11:0] axi_apb = {
    slv_resp[`GATE_SLV_AW_READY], slv_resp[`GATE_SLV_AR_READY], slv_resp[`GATE_SLV_W_READY],
    slv_resp[`GATE_SLV_B_VALID], slv_resp[`GATE_SLV_R_VALID],
    mst_req[`GATE_MST_AW_VALID], mst_req[`GATE_MST_W_VALID], mst_req[`GATE_MST_B_READY],
    mst_req[`GATE_MST_AR_VALID], mst_req[`GATE_MST_R_READY],
    apb_resp[`GATE_APB_PREADY], apb_resp[`GATE_APB_PSLVERR]};
  wire [`GATE_SLOTS+`GATE_FAULT_CODE_W+12:0] control =
      {fault_valid, fault_code, irq_host, axi_apb};

  integer cycle = 0, errors = 0;
  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    if (cycle == RESET_CYCLES) rst_n <= 1'b1;
    if (cycle >= RESET_CYCLES - 1 && ^control === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10)
        $display("cycle %0d: unknown control output: fault_valid %b fault_code %b irq_host %b\
 slv aw/ar/w_ready b/r_valid, mst aw/w_valid b_ready ar_valid r_ready, apb pready pslverr %b",
                 cycle, fault_valid, fault_code, irq_host, axi_apb);
    end
    if (cycle == RESET_CYCLES + CHECK_CYCLES) begin
      if (errors == 0)
        $display("PASS: control outputs known from the last reset cycle to %0d cycles after",
                 CHECK_CYCLES);
      else $display("FAIL: %0d cycles with an unknown control output", errors);
      $finish;
    end
  end
endmodule
