// dl_debug_cmd: abstract command engine of the debug module. cmd_start_i (one cycle, while
// idle) captures the command, data0, data1 and the selected hart; the checks of the debug
// specification run in the next cycle; an access-register command then sends one request to
// the hart's debug register port and waits for its response; an access-memory command sends
// one word access to the bus master and waits for its response. done_o (one cycle) ends every
// command, with cmderr and the data0 / data1 writes. busy_o is high from the start to done_o.
// Latency: a failed check ends in the cycle after the start; an access ends the cycle after
// its response. Handshakes: debug register port valid/ready with one in-order response per
// request; bus master valid/ready with one response per request.
module dl_debug_cmd #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  parameter  type             dbg_req_t = dl_pkg::dl_dbg_reg_req_t,
  parameter  type             dbg_rsp_t = dl_pkg::dl_dbg_reg_rsp_t,
  localparam int unsigned     NumCores  = Cfg.NumCores
) (
  // clock and reset
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // command from the registers
  input  logic                                  start_i,
  input  logic                   [        31:0] command_i,
  input  logic                   [        31:0] data0_i,
  input  logic                   [        31:0] data1_i,
  input  logic                   [NumCores-1:0] hart_i,           // one-hot or 0
  // hart status
  input  logic                   [NumCores-1:0] core_helper_i,
  input  logic                   [NumCores-1:0] halted_i,
  // result
  output logic                                  busy_o,
  output logic                                  done_o,
  output dl_debug_pkg::cmderr_e                 err_o,
  output logic                                  data0_we_o,
  output logic                   [        31:0] data0_o,
  output logic                                  data1_we_o,
  output logic                   [        31:0] data1_o,
  // debug register ports of the slots
  output logic                   [NumCores-1:0] dbg_req_valid_o,
  output dbg_req_t               [NumCores-1:0] dbg_req_o,
  input  logic                   [NumCores-1:0] dbg_req_ready_i,
  input  logic                   [NumCores-1:0] dbg_rsp_valid_i,
  input  dbg_rsp_t               [NumCores-1:0] dbg_rsp_i,
  // bus master
  output logic                                  bus_req_valid_o,
  input  logic                                  bus_req_ready_i,
  output dl_debug_pkg::bus_req_t                bus_req_o,
  input  logic                                  bus_rsp_valid_i,
  input  dl_debug_pkg::bus_rsp_t                bus_rsp_i
);

  import dl_debug_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_debug_cmd: invalid configuration");
  end

  typedef enum logic [2:0] {
    CmdIdle,
    CmdCheck,  // decode and checks of the captured command
    CmdRegReq,  // register request offered to the hart's port
    CmdRegRsp,  // waiting for the register response
    CmdBusReq,  // word access offered to the bus master
    CmdBusRsp,  // waiting for the bus response
    CmdDone  // result valid for one cycle
  } cmd_state_e;

  cmd_state_e                state_q;
  cmd_state_e                state_d;
  logic       [        31:0] command_q;
  logic       [        31:0] data0_q;
  logic       [        31:0] data1_q;
  logic       [NumCores-1:0] hart_q;
  cmderr_e                   err_q;
  cmderr_e                   err_d;
  logic                      data0_we_q;
  logic       [        31:0] data0_res_q;
  logic                      data1_we_q;

  // ---------------------------------------------------------------------------------------------
  // Command fields and checks
  // ---------------------------------------------------------------------------------------------

  logic       [         7:0] cmdtype;
  logic       [         2:0] size;  // aarsize / aamsize
  logic                      postexec;
  logic                      transfer;
  logic                      write;
  logic       [        15:0] regno;
  logic                      postincrement;
  assign cmdtype       = command_q[31:24];
  assign size          = command_q[22:20];
  assign postincrement = command_q[19];
  assign postexec      = command_q[18];
  assign transfer      = command_q[17];
  assign write         = command_q[16];
  assign regno         = command_q[15:0];

  // aamvirtual is ignored: addresses are physical.
  logic unused_virtual;
  assign unused_virtual = command_q[23];

  logic hart_ok;  // halted and available
  logic regno_ok;
  logic misaligned;
  logic [31:0] step;  // aampostincrement step
  assign hart_ok = |(hart_q & halted_i & ~core_helper_i);
  assign regno_ok = (regno <= RegnoCsrLast) ||
                    ((regno >= RegnoGprFirst) && (regno <= RegnoGprLast));
  assign misaligned = ((size == 3'd1) && data1_q[0]) || ((size == 3'd2) && (data1_q[1:0] != '0));
  assign step = (size == 3'd0) ? 32'd1 : ((size == 3'd1) ? 32'd2 : 32'd4);

  // The check of the captured command: the error, or the access to start.
  cmderr_e check_err;
  logic    check_reg;
  logic    check_bus;

  always_comb begin : proc_check
    check_err = CmdErrNone;
    check_reg = 1'b0;
    check_bus = 1'b0;
    if (cmdtype == CmdAccessRegister) begin
      if ((size != 3'd2) || postexec) begin
        check_err = CmdErrNotSupported;
      end else if (!transfer) begin
        check_err = CmdErrNone;
      end else if (!hart_ok) begin
        check_err = CmdErrHaltResume;
      end else if (!regno_ok) begin
        check_err = CmdErrException;
      end else begin
        check_reg = 1'b1;
      end
    end else if (cmdtype == CmdAccessMemory) begin
      if (size > 3'd2) begin
        check_err = CmdErrNotSupported;
      end else if (misaligned) begin
        check_err = CmdErrBus;
      end else begin
        check_bus = 1'b1;
      end
    end else begin
      check_err = CmdErrNotSupported;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------

  logic     reg_rsp_valid;
  dbg_rsp_t reg_rsp;
  logic     reg_req_ready;

  always_comb begin : proc_reg_rsp
    reg_rsp_valid = |(dbg_rsp_valid_i & hart_q);
    reg_req_ready = |(dbg_req_ready_i & hart_q);
    reg_rsp       = '0;
    for (int unsigned h = 0; h < NumCores; h++) begin
      if (hart_q[h]) begin
        reg_rsp = dbg_rsp_i[h];
      end
    end
  end

  always_comb begin : proc_next
    state_d = state_q;
    err_d   = err_q;
    case (state_q)
      CmdIdle: begin
        if (start_i) begin
          state_d = CmdCheck;
          err_d   = CmdErrNone;
        end
      end
      CmdCheck: begin
        err_d = check_err;
        if (check_reg) begin
          state_d = CmdRegReq;
        end else if (check_bus) begin
          state_d = CmdBusReq;
        end else begin
          state_d = CmdDone;
        end
      end
      CmdRegReq: begin
        if (reg_req_ready) begin
          state_d = CmdRegRsp;
        end
      end
      CmdRegRsp: begin
        if (reg_rsp_valid) begin
          state_d = CmdDone;
          err_d   = reg_rsp.err ? CmdErrException : CmdErrNone;
        end
      end
      CmdBusReq: begin
        if (bus_req_ready_i) begin
          state_d = CmdBusRsp;
        end
      end
      CmdBusRsp: begin
        if (bus_rsp_valid_i) begin
          state_d = CmdDone;
          err_d   = bus_rsp_i.err ? CmdErrBus : CmdErrNone;
        end
      end
      CmdDone: state_d = CmdIdle;
      default: state_d = CmdIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      state_q <= CmdIdle;
      err_q   <= CmdErrNone;
    end else begin
      state_q <= state_d;
      err_q   <= err_d;
    end
  end

  // Captured command and results (datapath, with enables).
  logic [ 1:0] byte_off;
  logic [31:0] load_value;
  assign byte_off = data1_q[1:0];

  always_comb begin : proc_load_value
    logic [31:0] shifted;
    shifted = bus_rsp_i.rdata >> {byte_off, 3'b000};
    case (size)
      3'd0:    load_value = {24'd0, shifted[7:0]};
      3'd1:    load_value = {16'd0, shifted[15:0]};
      default: load_value = shifted;
    endcase
  end

  always_ff @(posedge clk_i) begin : proc_capture
    if (start_i && (state_q == CmdIdle)) begin
      command_q <= command_i;
      data0_q   <= data0_i;
      data1_q   <= data1_i;
      hart_q    <= hart_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_results
    if (!rst_ni) begin
      data0_we_q <= 1'b0;
      data1_we_q <= 1'b0;
    end else if (state_q == CmdCheck) begin
      data0_we_q <= 1'b0;
      data1_we_q <= 1'b0;
    end else if ((state_q == CmdRegRsp) && reg_rsp_valid) begin
      data0_we_q <= !write && !reg_rsp.err;
    end else if ((state_q == CmdBusRsp) && bus_rsp_valid_i) begin
      data0_we_q <= !write && !bus_rsp_i.err;
      data1_we_q <= postincrement && !bus_rsp_i.err;
    end
  end

  always_ff @(posedge clk_i) begin : proc_result_data
    if ((state_q == CmdRegRsp) && reg_rsp_valid) begin
      data0_res_q <= reg_rsp.rdata;
    end else if ((state_q == CmdBusRsp) && bus_rsp_valid_i) begin
      data0_res_q <= load_value;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  assign busy_o     = (state_q != CmdIdle);
  assign done_o     = (state_q == CmdDone);
  assign err_o      = err_q;
  assign data0_we_o = data0_we_q;
  assign data0_o    = data0_res_q;
  assign data1_we_o = data1_we_q;
  assign data1_o    = data1_q + step;

  always_comb begin : proc_dbg_req
    for (int unsigned h = 0; h < NumCores; h++) begin
      dbg_req_valid_o[h] = (state_q == CmdRegReq) && hart_q[h];
      dbg_req_o[h]       = '0;
      dbg_req_o[h].write = write;
      dbg_req_o[h].regno = regno;
      dbg_req_o[h].wdata = data0_q;
    end
  end

  always_comb begin : proc_bus_req
    bus_req_valid_o = (state_q == CmdBusReq);
    bus_req_o       = '0;
    bus_req_o.addr  = data1_q;
    bus_req_o.we    = write;
    case (size)
      3'd0:    bus_req_o.be = 4'b0001 << byte_off;
      3'd1:    bus_req_o.be = 4'b0011 << byte_off;
      default: bus_req_o.be = 4'b1111;
    endcase
    bus_req_o.wdata = data0_q << {byte_off, 3'b000};
  end

`ifndef SYNTHESIS
  a_hart_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hart_q) || !busy_o);
  a_reg_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |dbg_req_valid_o && !reg_req_ready |=> $stable(
    dbg_req_valid_o
  ) && $stable(
    dbg_req_o
  ));
  a_bus_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus_req_valid_o && !bus_req_ready_i |=> bus_req_valid_o && $stable(
    bus_req_o
  ));
  a_reg_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |(dbg_rsp_valid_i & hart_q) |-> state_q == CmdRegRsp);
  a_bus_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_rsp_valid_i |-> state_q == CmdBusRsp);
`endif

endmodule
