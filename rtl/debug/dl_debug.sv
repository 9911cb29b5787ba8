// dl_debug: the cluster's debug module, a subset of the RISC-V External Debug Support 0.13.2
// (debug-module specification). APB4 completer on clk_fabric (dl_debug_apb) whose accesses cross
// to clk_core; debug module registers and hart control (dl_debug_regs); abstract command engine
// (dl_debug_cmd) on the slots' debug register ports; bus master (dl_debug_bus) to the scratchpad
// (through dl_debug_spm_merge, outside this module, ahead of slave lane 0), the register bus
// and the fabric master's debug word source. Harts are logical cores: the module drives the
// slot of hart h; the redundancy unit fans a main slot out to its group.
// Latency: see the parts; an APB access waits for both crossings.
// Handshakes: APB4; per slot halt and resume request levels and the debug register port
// (valid/ready, in-order responses); scratchpad and fabric valid/gnt; register bus valid/ready.
module dl_debug #(
  parameter  dl_pkg::dl_cfg_t Cfg         = dl_pkg::DlCfgFlowOffload,
  parameter  type             apb_req_t   = logic,
  parameter  type             apb_resp_t  = logic,
  parameter  type             dbg_req_t   = dl_pkg::dl_dbg_reg_req_t,
  parameter  type             dbg_rsp_t   = dl_pkg::dl_dbg_reg_rsp_t,
  parameter  type             spm_req_t   = dl_pkg::dl_spm_req_t,
  parameter  type             spm_rsp_t   = dl_pkg::dl_spm_rsp_t,
  parameter  type             reg_req_t   = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t   = dl_pkg::dl_reg_rsp_t,
  parameter  type             data_req_t  = dl_pkg::dl_data_req_t,
  parameter  type             data_rsp_t  = dl_pkg::dl_data_rsp_t,
  localparam int unsigned     NumCores    = Cfg.NumCores,
  localparam int unsigned     PageIdxBits = 8
) (
  // APB side
  input  logic                        clk_fabric_i,
  input  logic                        rst_fabric_ni,
  input  apb_req_t                    apb_req_i,
  output apb_resp_t                   apb_resp_o,
  // core clock and reset
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // hart status from the redundancy unit and the slots
  input  logic      [   NumCores-1:0] core_helper_i,
  input  logic      [   NumCores-1:0] core_held_i,
  input  logic      [   NumCores-1:0] halted_i,
  // per slot halt and resume requests
  output logic      [   NumCores-1:0] halt_req_o,
  output logic      [   NumCores-1:0] resume_req_o,
  // per slot debug register port
  output logic      [   NumCores-1:0] dbg_reg_req_valid_o,
  output dbg_req_t  [   NumCores-1:0] dbg_reg_req_o,
  input  logic      [   NumCores-1:0] dbg_reg_req_ready_i,
  input  logic      [   NumCores-1:0] dbg_reg_rsp_valid_i,
  input  dbg_rsp_t  [   NumCores-1:0] dbg_reg_rsp_i,
  // bus master: scratchpad (into the slave-lane merge)
  output logic                        spm_req_valid_o,
  output spm_req_t                    spm_req_o,
  input  logic                        spm_gnt_i,
  input  logic                        spm_rsp_valid_i,
  input  spm_rsp_t                    spm_rsp_i,
  // bus master: register bus requester RegSrcDebug
  output logic                        reg_req_valid_o,
  output reg_req_t                    reg_req_o,
  output logic      [PageIdxBits-1:0] reg_req_page_o,
  input  logic                        reg_req_ready_i,
  input  logic                        reg_rsp_valid_i,
  input  reg_rsp_t                    reg_rsp_i,
  // bus master: fabric master's debug word source
  output logic                        fab_req_valid_o,
  output data_req_t                   fab_req_o,
  input  logic                        fab_gnt_i,
  input  logic                        fab_rsp_valid_i,
  input  data_rsp_t                   fab_rsp_i
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_debug: invalid configuration");
  end

  logic                                  dm_req_valid;
  logic                                  dm_req_ready;
  dl_debug_pkg::dm_req_t                 dm_req;
  logic                                  dm_rsp_valid;
  logic                                  dm_rsp_ready;
  dl_debug_pkg::dm_rsp_t                 dm_rsp;

  logic                                  cmd_start;
  logic                   [        31:0] cmd_command;
  logic                   [        31:0] cmd_data0;
  logic                   [        31:0] cmd_data1;
  logic                   [NumCores-1:0] cmd_hart;
  logic                                  cmd_busy;
  logic                                  cmd_done;
  dl_debug_pkg::cmderr_e                 cmd_err;
  logic                                  cmd_data0_we;
  logic                   [        31:0] cmd_data0_res;
  logic                                  cmd_data1_we;
  logic                   [        31:0] cmd_data1_res;

  logic                                  bus_req_valid;
  logic                                  bus_req_ready;
  dl_debug_pkg::bus_req_t                bus_req;
  logic                                  bus_rsp_valid;
  dl_debug_pkg::bus_rsp_t                bus_rsp;

  dl_debug_apb #(
    .apb_req_t (apb_req_t),
    .apb_resp_t(apb_resp_t),
    .dm_req_t  (dl_debug_pkg::dm_req_t),
    .dm_rsp_t  (dl_debug_pkg::dm_rsp_t)
  ) u_apb (
    .clk_fabric_i  (clk_fabric_i),
    .rst_fabric_ni (rst_fabric_ni),
    .apb_req_i     (apb_req_i),
    .apb_resp_o    (apb_resp_o),
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dm_req_valid_o(dm_req_valid),
    .dm_req_ready_i(dm_req_ready),
    .dm_req_o      (dm_req),
    .dm_rsp_valid_i(dm_rsp_valid),
    .dm_rsp_ready_o(dm_rsp_ready),
    .dm_rsp_i      (dm_rsp)
  );

  dl_debug_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (dm_req_valid),
    .req_ready_o   (dm_req_ready),
    .req_i         (dm_req),
    .rsp_valid_o   (dm_rsp_valid),
    .rsp_ready_i   (dm_rsp_ready),
    .rsp_o         (dm_rsp),
    .core_helper_i (core_helper_i),
    .core_held_i   (core_held_i),
    .halted_i      (halted_i),
    .halt_req_o    (halt_req_o),
    .resume_req_o  (resume_req_o),
    .cmd_start_o   (cmd_start),
    .cmd_command_o (cmd_command),
    .cmd_data0_o   (cmd_data0),
    .cmd_data1_o   (cmd_data1),
    .cmd_hart_o    (cmd_hart),
    .cmd_busy_i    (cmd_busy),
    .cmd_done_i    (cmd_done),
    .cmd_err_i     (cmd_err),
    .cmd_data0_we_i(cmd_data0_we),
    .cmd_data0_i   (cmd_data0_res),
    .cmd_data1_we_i(cmd_data1_we),
    .cmd_data1_i   (cmd_data1_res)
  );

  dl_debug_cmd #(
    .Cfg      (Cfg),
    .dbg_req_t(dbg_req_t),
    .dbg_rsp_t(dbg_rsp_t)
  ) u_cmd (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (cmd_start),
    .command_i      (cmd_command),
    .data0_i        (cmd_data0),
    .data1_i        (cmd_data1),
    .hart_i         (cmd_hart),
    .core_helper_i  (core_helper_i),
    .halted_i       (halted_i),
    .busy_o         (cmd_busy),
    .done_o         (cmd_done),
    .err_o          (cmd_err),
    .data0_we_o     (cmd_data0_we),
    .data0_o        (cmd_data0_res),
    .data1_we_o     (cmd_data1_we),
    .data1_o        (cmd_data1_res),
    .dbg_req_valid_o(dbg_reg_req_valid_o),
    .dbg_req_o      (dbg_reg_req_o),
    .dbg_req_ready_i(dbg_reg_req_ready_i),
    .dbg_rsp_valid_i(dbg_reg_rsp_valid_i),
    .dbg_rsp_i      (dbg_reg_rsp_i),
    .bus_req_valid_o(bus_req_valid),
    .bus_req_ready_i(bus_req_ready),
    .bus_req_o      (bus_req),
    .bus_rsp_valid_i(bus_rsp_valid),
    .bus_rsp_i      (bus_rsp)
  );

  dl_debug_bus #(
    .Cfg       (Cfg),
    .spm_req_t (spm_req_t),
    .spm_rsp_t (spm_rsp_t),
    .reg_req_t (reg_req_t),
    .reg_rsp_t (reg_rsp_t),
    .data_req_t(data_req_t),
    .data_rsp_t(data_rsp_t)
  ) u_bus (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (bus_req_valid),
    .req_ready_o    (bus_req_ready),
    .req_i          (bus_req),
    .rsp_valid_o    (bus_rsp_valid),
    .rsp_o          (bus_rsp),
    .spm_req_valid_o(spm_req_valid_o),
    .spm_req_o      (spm_req_o),
    .spm_gnt_i      (spm_gnt_i),
    .spm_rsp_valid_i(spm_rsp_valid_i),
    .spm_rsp_i      (spm_rsp_i),
    .reg_req_valid_o(reg_req_valid_o),
    .reg_req_o      (reg_req_o),
    .reg_req_page_o (reg_req_page_o),
    .reg_req_ready_i(reg_req_ready_i),
    .reg_rsp_valid_i(reg_rsp_valid_i),
    .reg_rsp_i      (reg_rsp_i),
    .fab_req_valid_o(fab_req_valid_o),
    .fab_req_o      (fab_req_o),
    .fab_gnt_i      (fab_gnt_i),
    .fab_rsp_valid_i(fab_rsp_valid_i),
    .fab_rsp_i      (fab_rsp_i)
  );

`ifndef SYNTHESIS
  // The slots' debug register ports: one request per command, to one slot.
  a_one_slot_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dbg_reg_req_valid_o));
`endif

endmodule
