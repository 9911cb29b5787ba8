// dl_debug_regs: debug module registers (dmcontrol, dmstatus, hartinfo, abstractcs, command,
// data0, data1, haltsum0) and the per-hart control of halt and resume requests. A register
// access is taken (req_ready_o) only while no answer waits to leave, and is answered in the
// next cycle (rsp_valid_o until rsp_ready_i). A command write starts the command engine
// (cmd_start_o, one cycle) unless cmderr is set; the engine's results (data0, data1 writes,
// cmderr) arrive with cmd_done_i. Busy rules of the debug specification apply while the engine
// runs. Halt requests are levels to the selected slot; a resume request is held until the
// slot leaves debug mode; requests to a helper wait until it is independent.
// Latency: halt_req_o in the cycle after the dmcontrol write; register reads answer the cycle
// after the access is taken.
module dl_debug_regs #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     NumCores = Cfg.NumCores
) (
  // clock and reset
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // register access from the APB crossing
  input  logic                                 req_valid_i,
  output logic                                 req_ready_o,
  input  dl_debug_pkg::dm_req_t                req_i,
  output logic                                 rsp_valid_o,
  input  logic                                 rsp_ready_i,
  output dl_debug_pkg::dm_rsp_t                rsp_o,
  // harts: status from the slots and the redundancy unit, requests to the slots
  input  logic                  [NumCores-1:0] core_helper_i,
  input  logic                  [NumCores-1:0] core_held_i,
  input  logic                  [NumCores-1:0] halted_i,
  output logic                  [NumCores-1:0] halt_req_o,
  output logic                  [NumCores-1:0] resume_req_o,
  // command engine
  output logic                                 cmd_start_o,
  output logic                  [        31:0] cmd_command_o,
  output logic                  [        31:0] cmd_data0_o,
  output logic                  [        31:0] cmd_data1_o,
  output logic                  [NumCores-1:0] cmd_hart_o,      // one-hot, 0 if nonexistent
  input  logic                                 cmd_busy_i,
  input  logic                                 cmd_done_i,
  input  dl_debug_pkg::cmderr_e                cmd_err_i,
  input  logic                                 cmd_data0_we_i,
  input  logic                  [        31:0] cmd_data0_i,
  input  logic                                 cmd_data1_we_i,
  input  logic                  [        31:0] cmd_data1_i
);

  import dl_debug_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_debug_regs: invalid configuration");
  end
  if (NumCores > (1 << HartSelBits)) begin : gen_hart_check
    $fatal(1, "dl_debug_regs: more cores than hartsello can select");
  end

  typedef logic [NumCores-1:0] hart_vec_t;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  logic                        dmactive_q;
  logic                        haltreq_q;
  logic      [HartSelBits-1:0] hartsel_q;
  logic      [           31:0] data0_q;
  logic      [           31:0] data1_q;
  cmderr_e                     cmderr_q;
  hart_vec_t                   havereset_q;
  hart_vec_t                   resumeack_q;
  hart_vec_t                   resume_pending_q;
  logic                        rsp_valid_q;
  logic      [           31:0] rsp_rdata_q;

  // ---------------------------------------------------------------------------------------------
  // Selected hart
  // ---------------------------------------------------------------------------------------------

  hart_vec_t                   sel_hart;  // one-hot of an existing selected hart
  logic                        sel_exists;
  logic                        sel_unavail;
  logic                        sel_halted;
  logic                        sel_running;
  logic                        sel_resumeack;
  logic                        sel_havereset;

  always_comb begin : proc_sel
    for (int unsigned h = 0; h < NumCores; h++) begin
      sel_hart[h] = (hartsel_q == HartSelBits'(h));
    end
    sel_exists    = (sel_hart != '0);
    sel_unavail   = |(sel_hart & core_helper_i);
    sel_halted    = |(sel_hart & ~core_helper_i & halted_i);
    sel_running   = |(sel_hart & ~core_helper_i & ~halted_i & ~core_held_i);
    sel_resumeack = |(sel_hart & ~core_helper_i & resumeack_q);
    sel_havereset = |(sel_hart & havereset_q);
  end

  // ---------------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------------

  logic take;
  logic wr;
  logic rd;
  logic busy_violation;  // a data or command access while the engine runs

  assign req_ready_o = !rsp_valid_q;
  assign take        = req_valid_i && req_ready_o;
  assign wr          = take && req_i.write;
  assign rd          = take && !req_i.write;

  always_comb begin : proc_busy_violation
    busy_violation = 1'b0;
    if (take && cmd_busy_i && dmactive_q) begin
      case (req_i.addr)
        DmData0, DmData1: busy_violation = 1'b1;
        DmCommand, DmAbstractCs: busy_violation = req_i.write;
        default: busy_violation = 1'b0;
      endcase
    end
  end

  // dmcontrol write fields
  logic w_haltreq;
  logic w_resumereq;
  logic w_ackhavereset;
  logic w_dmactive;
  assign w_haltreq      = req_i.wdata[31];
  assign w_resumereq    = req_i.wdata[30];
  assign w_ackhavereset = req_i.wdata[28];
  assign w_dmactive     = req_i.wdata[0];

  logic ctrl_write;
  logic cmd_write;
  assign ctrl_write = wr && (req_i.addr == DmControl);
  assign cmd_write  = wr && (req_i.addr == DmCommand) && dmactive_q && !cmd_busy_i;

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------

  logic [31:0] read_value;

  always_comb begin : proc_read
    read_value = '0;
    case (req_i.addr)
      DmData0:    read_value = data0_q;
      DmData1:    read_value = data1_q;
      DmControl: begin
        read_value[31]    = haltreq_q;
        read_value[25:16] = hartsel_q;
        read_value[0]     = dmactive_q;
      end
      DmStatus: begin
        read_value[19]  = sel_havereset;
        read_value[18]  = sel_havereset;
        read_value[17]  = sel_resumeack;
        read_value[16]  = sel_resumeack;
        read_value[15]  = !sel_exists;
        read_value[14]  = !sel_exists;
        read_value[13]  = sel_unavail;
        read_value[12]  = sel_unavail;
        read_value[11]  = sel_running;
        read_value[10]  = sel_running;
        read_value[9]   = sel_halted;
        read_value[8]   = sel_halted;
        read_value[7]   = 1'b1;  // authenticated
        read_value[3:0] = DmVersion013;
      end
      DmAbstractCs: begin
        read_value[12]   = cmd_busy_i;
        read_value[10:8] = cmderr_q;
        read_value[3:0]  = DataCount;
      end
      DmHaltSum0: read_value[NumCores-1:0] = halted_i & ~core_helper_i;
      default:    read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_valid
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (take) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_data
    if (take) begin
      rsp_rdata_q <= rd ? read_value : '0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o.rdata = rsp_rdata_q;

  // ---------------------------------------------------------------------------------------------
  // Register updates
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_control
    if (!rst_ni) begin
      dmactive_q <= 1'b0;
      haltreq_q  <= 1'b0;
      hartsel_q  <= '0;
    end else if (ctrl_write && !w_dmactive) begin
      dmactive_q <= 1'b0;
      haltreq_q  <= 1'b0;
      hartsel_q  <= '0;
    end else if (ctrl_write) begin
      dmactive_q <= 1'b1;
      // The first write with dmactive = 1 only activates the module.
      if (dmactive_q) begin
        haltreq_q <= w_haltreq;
        hartsel_q <= req_i.wdata[25:16];
      end
    end
  end

  // data0 and data1: written by the debugger while idle, by the engine when it finishes.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_data
    if (!rst_ni) begin
      data0_q <= '0;
      data1_q <= '0;
    end else if (!dmactive_q) begin
      data0_q <= '0;
      data1_q <= '0;
    end else begin
      if (cmd_done_i && cmd_data0_we_i) begin
        data0_q <= cmd_data0_i;
      end else if (wr && (req_i.addr == DmData0) && !cmd_busy_i) begin
        data0_q <= req_i.wdata;
      end
      if (cmd_done_i && cmd_data1_we_i) begin
        data1_q <= cmd_data1_i;
      end else if (wr && (req_i.addr == DmData1) && !cmd_busy_i) begin
        data1_q <= req_i.wdata;
      end
    end
  end

  // cmderr: set by a busy violation or a command's error if clear, cleared by writing ones.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cmderr
    if (!rst_ni) begin
      cmderr_q <= CmdErrNone;
    end else if (!dmactive_q) begin
      cmderr_q <= CmdErrNone;
    end else if (cmderr_q == CmdErrNone) begin
      if (busy_violation) begin
        cmderr_q <= CmdErrBusy;
      end else if (cmd_done_i) begin
        cmderr_q <= cmd_err_i;
      end
    end else if (wr && (req_i.addr == DmAbstractCs) && !cmd_busy_i) begin
      cmderr_q <= cmderr_e'(cmderr_q & ~req_i.wdata[10:8]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Harts: halt, resume, havereset
  // ---------------------------------------------------------------------------------------------

  logic resume_write;
  logic halt_write;
  assign resume_write = ctrl_write && w_dmactive && dmactive_q && w_resumereq && !w_haltreq;
  assign halt_write   = ctrl_write && w_dmactive && dmactive_q && w_haltreq;

  hart_vec_t write_sel;  // the harts that hartsello of the written dmcontrol value selects
  always_comb begin : proc_write_sel
    for (int unsigned h = 0; h < NumCores; h++) begin
      write_sel[h] = (req_i.wdata[25:16] == HartSelBits'(h));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_harts
    if (!rst_ni) begin
      havereset_q      <= '1;
      resumeack_q      <= '0;
      resume_pending_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumCores; h++) begin
        if (ctrl_write && w_dmactive && dmactive_q && w_ackhavereset && write_sel[h]) begin
          havereset_q[h] <= 1'b0;
        end
        if (!dmactive_q || (ctrl_write && !w_dmactive)) begin
          resumeack_q[h]      <= 1'b0;
          resume_pending_q[h] <= 1'b0;
        end else if (resume_write && write_sel[h]) begin
          // To a running hart the resume is acknowledged at once.
          resumeack_q[h]      <= !halted_i[h] && !core_helper_i[h];
          resume_pending_q[h] <= halted_i[h] || core_helper_i[h];
        end else if (halt_write && write_sel[h]) begin
          resume_pending_q[h] <= 1'b0;
        end else if (resume_pending_q[h] && !core_helper_i[h] && !halted_i[h]) begin
          resume_pending_q[h] <= 1'b0;
          resumeack_q[h]      <= 1'b1;
        end
      end
    end
  end

  always_comb begin : proc_requests
    for (int unsigned h = 0; h < NumCores; h++) begin
      halt_req_o[h]   = dmactive_q && haltreq_q && sel_hart[h] && !core_helper_i[h];
      resume_req_o[h] = resume_pending_q[h] && !core_helper_i[h] && !halt_req_o[h];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Command start
  // ---------------------------------------------------------------------------------------------

  assign cmd_start_o   = cmd_write && (cmderr_q == CmdErrNone);
  assign cmd_command_o = req_i.wdata;
  assign cmd_data0_o   = data0_q;
  assign cmd_data1_o   = data1_q;
  assign cmd_hart_o    = sel_hart;

`ifndef SYNTHESIS
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
    rsp_o
  ));
  a_halt_one_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(halt_req_o));
  a_halt_resume_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (halt_req_o & resume_req_o) == '0);
  a_no_request_to_helper :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((halt_req_o | resume_req_o) & core_helper_i) == '0);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_start_o |-> !cmd_busy_i);
  a_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_done_i |-> cmd_busy_i);
`endif

endmodule
