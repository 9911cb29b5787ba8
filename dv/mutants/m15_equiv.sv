// m15_equiv: sequential equivalence of dl_core_debug (gold) and its mutant m15 (gate,
// dl_core_debug_gate, made by dv/mutants/mutants.py): the same inputs into both from reset, every
// output compared in every cycle. Both start from the same register values (zero, set by the
// proof script) and reset is asserted in the first cycle.
module m15_equiv
  import dl_core_backend_pkg::*;
(
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic                           clear_i,
  input logic                           resume_req_i,
  input logic                           enter_i,
  input dbg_cause_e                     enter_cause_i,
  input logic                    [31:0] enter_pc_i,
  input dl_pkg::dl_priv_e               priv_i,
  input logic                           issued_i,
  input logic                           pipe_empty_i,
  input csr_acc_t                       csr_acc_i,
  input logic                           reg_req_valid_i,
  input dl_pkg::dl_dbg_reg_req_t        reg_req_i,
  input logic                    [31:0] gpr_rdata_i,
  input logic                    [31:0] dbg_csr_rdata_i,
  input logic                           dbg_csr_hit_i
);
  // every output of one instance, packed in port order
  typedef struct packed {
    logic                    debug_mode;
    logic                    resume;
    dl_pkg::dl_priv_e        resume_priv;
    logic [31:0]             dpc;
    logic                    ebreakm;
    logic                    ebreaku;
    logic                    step_active;
    logic                    single_only;
    logic                    issue_block;
    logic                    step_enter;
    logic [31:0]             csr_rdata;
    logic                    csr_hit;
    logic                    reg_req_ready;
    logic                    reg_rsp_valid;
    dl_pkg::dl_dbg_reg_rsp_t reg_rsp;
    logic [4:0]              gpr_raddr;
    logic                    gpr_we;
    logic [4:0]              gpr_waddr;
    logic [31:0]             gpr_wdata;
    csr_acc_t                dbg_csr_acc;
  } outs_t;

  outs_t gold;
  outs_t gate;

  dl_core_debug u_gold (
    .clk_i,
    .rst_ni,
    .clear_i,
    .resume_req_i,
    .enter_i,
    .enter_cause_i,
    .enter_pc_i,
    .priv_i,
    .issued_i,
    .pipe_empty_i,
    .csr_acc_i,
    .reg_req_valid_i,
    .reg_req_i,
    .gpr_rdata_i,
    .dbg_csr_rdata_i,
    .dbg_csr_hit_i,
    .debug_mode_o   (gold.debug_mode),
    .resume_o       (gold.resume),
    .resume_priv_o  (gold.resume_priv),
    .dpc_o          (gold.dpc),
    .ebreakm_o      (gold.ebreakm),
    .ebreaku_o      (gold.ebreaku),
    .step_active_o  (gold.step_active),
    .single_only_o  (gold.single_only),
    .issue_block_o  (gold.issue_block),
    .step_enter_o   (gold.step_enter),
    .csr_rdata_o    (gold.csr_rdata),
    .csr_hit_o      (gold.csr_hit),
    .reg_req_ready_o(gold.reg_req_ready),
    .reg_rsp_valid_o(gold.reg_rsp_valid),
    .reg_rsp_o      (gold.reg_rsp),
    .gpr_raddr_o    (gold.gpr_raddr),
    .gpr_we_o       (gold.gpr_we),
    .gpr_waddr_o    (gold.gpr_waddr),
    .gpr_wdata_o    (gold.gpr_wdata),
    .dbg_csr_acc_o  (gold.dbg_csr_acc)
  );

  dl_core_debug_gate u_gate (
    .clk_i,
    .rst_ni,
    .clear_i,
    .resume_req_i,
    .enter_i,
    .enter_cause_i,
    .enter_pc_i,
    .priv_i,
    .issued_i,
    .pipe_empty_i,
    .csr_acc_i,
    .reg_req_valid_i,
    .reg_req_i,
    .gpr_rdata_i,
    .dbg_csr_rdata_i,
    .dbg_csr_hit_i,
    .debug_mode_o   (gate.debug_mode),
    .resume_o       (gate.resume),
    .resume_priv_o  (gate.resume_priv),
    .dpc_o          (gate.dpc),
    .ebreakm_o      (gate.ebreakm),
    .ebreaku_o      (gate.ebreaku),
    .step_active_o  (gate.step_active),
    .single_only_o  (gate.single_only),
    .issue_block_o  (gate.issue_block),
    .step_enter_o   (gate.step_enter),
    .csr_rdata_o    (gate.csr_rdata),
    .csr_hit_o      (gate.csr_hit),
    .reg_req_ready_o(gate.reg_req_ready),
    .reg_rsp_valid_o(gate.reg_rsp_valid),
    .reg_rsp_o      (gate.reg_rsp),
    .gpr_raddr_o    (gate.gpr_raddr),
    .gpr_we_o       (gate.gpr_we),
    .gpr_waddr_o    (gate.gpr_waddr),
    .gpr_wdata_o    (gate.gpr_wdata),
    .dbg_csr_acc_o  (gate.dbg_csr_acc)
  );

  // reset in the first cycle
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;
  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  always_comb begin
    if (!first_q) assert (gold == gate);
  end
endmodule
