// du_if: the clk_core side of the debug module's unit bench: hart status into the module, its
// per-slot halt, resume and debug register ports, and its bus master's three ports. The bench's
// classes drive and sample it at the falling edge of the clock; the module samples at the
// rising edge.
interface du_if #(
  parameter int unsigned NumCores = 3
) (
  input logic clk_i,
  input logic rst_ni
);
  logic                    [NumCores-1:0] core_helper;
  logic                    [NumCores-1:0] core_held;
  logic                    [NumCores-1:0] halted;
  logic                    [NumCores-1:0] halt_req;
  logic                    [NumCores-1:0] resume_req;
  // debug register port per slot (valid/ready, responses in order)
  logic                    [NumCores-1:0] dbg_req_valid;
  dl_pkg::dl_dbg_reg_req_t                dbg_req         [NumCores];
  logic                    [NumCores-1:0] dbg_req_ready;
  logic                    [NumCores-1:0] dbg_rsp_valid;
  dl_pkg::dl_dbg_reg_rsp_t                dbg_rsp         [NumCores];
  // bus master: scratchpad (valid/gnt, response the cycle after the grant)
  logic                                   spm_req_valid;
  dl_pkg::dl_spm_req_t                    spm_req;
  logic                                   spm_gnt;
  logic                                   spm_rsp_valid;
  dl_pkg::dl_spm_rsp_t                    spm_rsp;
  // bus master: register bus (valid/ready with the page; response valid)
  logic                                   reg_req_valid;
  dl_pkg::dl_reg_req_t                    reg_req;
  logic                    [         7:0] reg_req_page;
  logic                                   reg_req_ready;
  logic                                   reg_rsp_valid;
  dl_pkg::dl_reg_rsp_t                    reg_rsp;
  // bus master: fabric word source (valid/gnt, response valid)
  logic                                   fab_req_valid;
  dl_pkg::dl_data_req_t                   fab_req;
  logic                                   fab_gnt;
  logic                                   fab_rsp_valid;
  dl_pkg::dl_data_rsp_t                   fab_rsp;
  longint                                 cycle;
  // the module's outputs as it drove them at the last rising edge, for the classes that work at
  // the falling edge (free of races with the module's flops)
  logic                    [NumCores-1:0] s_halt_req;
  logic                    [NumCores-1:0] s_resume_req;
  logic                    [NumCores-1:0] s_dbg_req_valid;
  dl_pkg::dl_dbg_reg_req_t                s_dbg_req       [NumCores];
  logic                                   s_spm_req_valid;
  dl_pkg::dl_spm_req_t                    s_spm_req;
  logic                                   s_reg_req_valid;
  dl_pkg::dl_reg_req_t                    s_reg_req;
  logic                    [         7:0] s_reg_req_page;
  logic                                   s_fab_req_valid;
  dl_pkg::dl_data_req_t                   s_fab_req;

  always @(posedge clk_i) begin
    cycle           <= rst_ni ? cycle + 1 : 0;
    s_halt_req      <= halt_req;
    s_resume_req    <= resume_req;
    s_dbg_req_valid <= dbg_req_valid;
    s_dbg_req       <= dbg_req;
    s_spm_req_valid <= spm_req_valid;
    s_spm_req       <= spm_req;
    s_reg_req_valid <= reg_req_valid;
    s_reg_req       <= reg_req;
    s_reg_req_page  <= reg_req_page;
    s_fab_req_valid <= fab_req_valid;
    s_fab_req       <= fab_req;
  end

  initial begin
    cycle         = 0;
    core_helper   = '0;
    core_held     = '0;
    halted        = '0;
    dbg_req_ready = '0;
    dbg_rsp_valid = '0;
    foreach (dbg_rsp[h]) dbg_rsp[h] = '0;
    spm_gnt       = 1'b0;
    spm_rsp_valid = 1'b0;
    spm_rsp       = '0;
    reg_req_ready = 1'b0;
    reg_rsp_valid = 1'b0;
    reg_rsp       = '0;
    fab_gnt       = 1'b0;
    fab_rsp_valid = 1'b0;
    fab_rsp       = '0;
  end
endinterface
