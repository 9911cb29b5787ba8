// dl_debug_model: the test bench's reference model of the debug module's registers, written from
// the debug module document (Registers, Harts, Halt, resume, step, Abstract commands) and the
// RISC-V External Debug Support 0.13.2 (Debug Module Registers). It predicts the value of every
// register read and the effect of every write, over an APB address. The state of the harts
// (which exist, which are helpers, halted or held) and the register and memory contents that
// commands reach come from a dl_debug_view that the test implements from its own knowledge
// (the core's trace against Spike, the memory models). The model does not know how long a
// command runs: the test tells it that a command has ended (command_done) when it reads
// abstractcs with busy low; reads while busy are predicted from the state before the command.
// Not compared: dmcontrol.haltreq on read (the debug specification leaves its read value to the
// implementation), a register that a running command will change (busy rules), and while
// dmactive is 0 haltsum0 and dmstatus' halted, running and unavailable bits (the debug module
// document says only that the registers hold their reset values; havereset is kept).

// What a model of the debug module needs from the rest of the cluster. The test implements it.
virtual class dl_debug_view;
  pure virtual function int unsigned num_harts();
  pure virtual function bit helper(int unsigned h);
  pure virtual function bit halted(int unsigned h);
  pure virtual function bit held(int unsigned h);
  // A register of a halted hart (regno as in abstract commands): value, whether known, error.
  pure virtual function void reg_read(int unsigned h, logic [15:0] regno, output logic [31:0] value,
                                      output bit known, output bit err);
  pure virtual function void reg_write(int unsigned h, logic [15:0] regno, logic [31:0] value,
                                       output bit err);
  // Memory by the module's bus master: bytes (1, 2 or 4) at a naturally aligned address.
  pure virtual function void mem_read(logic [31:0] addr, int unsigned bytes,
                                      output logic [31:0] value, output bit known, output bit err);
  pure virtual function void mem_write(logic [31:0] addr, int unsigned bytes, logic [31:0] value,
                                       output bit err);
endclass

class dl_debug_model;
  // register numbers (the debug specification's)
  localparam logic [6:0] RegData0 = 7'h04;
  localparam logic [6:0] RegData1 = 7'h05;
  localparam logic [6:0] RegDmControl = 7'h10;
  localparam logic [6:0] RegDmStatus = 7'h11;
  localparam logic [6:0] RegHartInfo = 7'h12;
  localparam logic [6:0] RegAbstractCs = 7'h16;
  localparam logic [6:0] RegCommand = 7'h17;
  localparam logic [6:0] RegAbstractAuto = 7'h18;
  localparam logic [6:0] RegSbCs = 7'h38;
  localparam logic [6:0] RegHaltSum0 = 7'h40;
  // cmderr codes
  localparam logic [2:0] ErrNone = 3'd0;
  localparam logic [2:0] ErrBusy = 3'd1;
  localparam logic [2:0] ErrNotSupported = 3'd2;
  localparam logic [2:0] ErrException = 3'd3;
  localparam logic [2:0] ErrHaltResume = 3'd4;
  localparam logic [2:0] ErrBus = 3'd5;
  localparam int unsigned MaxHarts = 16;

  dl_debug_view        view;
  bit                  dmactive;
  logic         [ 9:0] hartsel;
  bit                  haltreq;
  bit                  havereset       [MaxHarts];
  bit                  resumeack       [MaxHarts];
  bit                  resume_pending  [MaxHarts];
  logic         [31:0] data0;
  logic         [31:0] data1;
  logic         [ 2:0] cmderr;
  bit                  busy;
  // outcome of the running command, applied by command_done()
  logic         [ 2:0] cmd_err;
  bit                  cmd_sets_data0;
  logic         [31:0] cmd_data0;
  bit                  cmd_data0_known;
  logic         [31:0] cmd_data1;
  bit                  cmd_mem_write;
  logic         [31:0] cmd_addr;
  int unsigned         cmd_bytes;
  bit                  cmd_reg_write;
  logic         [15:0] cmd_regno;
  int unsigned         cmd_hart;
  bit                  data0_known;
  int unsigned         commands;
  int unsigned         err_count       [       8];

  function new(dl_debug_view view);
    this.view = view;
    commands  = 0;
    foreach (err_count[i]) err_count[i] = 0;
    reset();
  endfunction

  // Cluster reset: every register to its reset value, every hart with havereset.
  function void reset();
    foreach (havereset[h]) havereset[h] = 1'b1;
    deactivate();
  endfunction

  // dmactive = 0: registers and resumeack to their reset values, havereset kept.
  function void deactivate();
    dmactive = 1'b0;
    hartsel  = '0;
    haltreq  = 1'b0;
    foreach (resumeack[h]) begin
      resumeack[h]      = 1'b0;
      resume_pending[h] = 1'b0;
    end
    data0       = '0;
    data1       = '0;
    data0_known = 1'b1;
    cmderr      = ErrNone;
    busy        = 1'b0;
  endfunction

  function bit exists(int unsigned h);
    return h < view.num_harts();
  endfunction

  function bit available(int unsigned h);
    return exists(h) && !view.helper(h);
  endfunction

  // The halt request the module drives: for the selected, available hart while haltreq is set.
  function int halt_target();
    if (dmactive && haltreq && available(hartsel)) return int'(hartsel);
    return -1;
  endfunction

  // Called every cycle (or after any hart change): a hart whose resume is pending sets
  // resumeack when it is no longer halted.
  function void update_harts();
    for (int unsigned h = 0; h < MaxHarts; h++) begin
      if (resume_pending[h] && exists(h) && !view.halted(h)) begin
        resume_pending[h] = 1'b0;
        resumeack[h]      = 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // APB access: PADDR[31:9] != 0 is a hole (PSLVERR, no effect); the register is PADDR[8:2].
  // ---------------------------------------------------------------------------------------------

  function bit is_hole(logic [31:0] paddr);
    return paddr[31:9] != 0;
  endfunction

  function void write(logic [31:0] paddr, logic [31:0] value);
    logic [6:0] regno;
    if (is_hole(paddr)) return;
    regno = paddr[8:2];
    if (regno == RegDmControl) begin
      write_dmcontrol(value);
      return;
    end
    if (!dmactive) return;
    case (regno)
      RegData0, RegData1, RegAbstractCs, RegCommand: begin
        if (busy) begin
          if (cmderr == ErrNone) cmderr = ErrBusy;
          return;
        end
        case (regno)
          RegData0: begin
            data0       = value;
            data0_known = 1'b1;
          end
          RegData1: data1 = value;
          RegAbstractCs: cmderr &= ~value[10:8];
          default: if (cmderr == ErrNone) start_command(value);
        endcase
      end
      default: ;
    endcase
  endfunction

  function void write_dmcontrol(logic [31:0] value);
    int unsigned h;
    if (!value[0]) begin
      deactivate();
      return;
    end
    if (!dmactive) begin
      // the write that sets dmactive only activates the module
      dmactive = 1'b1;
      return;
    end
    hartsel = value[25:16];
    haltreq = value[31];
    h       = int'(hartsel);
    if (value[28] && exists(h)) havereset[h] = 1'b0;
    if (value[30] && !value[31] && available(h)) begin
      resumeack[h] = 1'b0;
      if (view.halted(h)) begin
        resume_pending[h] = 1'b1;
      end else begin
        resumeack[h] = 1'b1;
      end
    end
  endfunction

  // Expected read value and the bits compared (mask); a read of data0/1 while busy sets cmderr.
  function logic [31:0] read(logic [31:0] paddr, output logic [31:0] mask);
    logic [6:0] regno;
    mask = '1;
    if (is_hole(paddr)) begin
      mask = '0;
      return '0;
    end
    regno = paddr[8:2];
    case (regno)
      RegData0: begin
        if (busy && dmactive && (cmderr == ErrNone)) cmderr = ErrBusy;
        if (!data0_known || (busy && cmd_sets_data0)) mask = '0;
        return data0;
      end
      RegData1: begin
        if (busy && dmactive && (cmderr == ErrNone)) cmderr = ErrBusy;
        if (busy && (cmd_data1 != data1)) mask = '0;
        return data1;
      end
      RegDmControl: begin
        mask[31] = 1'b0;
        return {6'b0, hartsel, 15'b0, dmactive};
      end
      RegDmStatus: begin
        // while dmactive is 0 the module holds its reset values; which harts it shows halted or
        // running then is not specified
        if (!dmactive) mask[13:8] = '0;
        return dmstatus();
      end
      RegHartInfo: return '0;
      RegAbstractCs: begin
        // busy as the module shows it is timing: compared by the caller (abstractcs())
        mask[12] = 1'b0;
        return {3'b0, 5'd0, 11'b0, 1'b0, 1'b0, cmderr, 4'b0, 4'd2};
      end
      RegCommand, RegAbstractAuto, RegSbCs: return '0;
      RegHaltSum0: begin
        if (!dmactive) mask = '0;
        return haltsum0();
      end
      default: return '0;
    endcase
  endfunction

  function logic [31:0] dmstatus();
    logic [31:0] v;
    int unsigned h;
    h = int'(hartsel);
    v = '0;
    v[3:0] = 4'd2;  // version 0.13
    v[7] = 1'b1;  // authenticated
    if (!exists(h)) begin
      v[15] = 1'b1;
      v[14] = 1'b1;
      return v;
    end
    v[19] = havereset[h];
    v[18] = havereset[h];
    if (view.helper(h)) begin
      v[13] = 1'b1;
      v[12] = 1'b1;
      return v;
    end
    v[17] = resumeack[h];
    v[16] = resumeack[h];
    v[11] = !view.halted(h) && !view.held(h);
    v[10] = v[11];
    v[9]  = view.halted(h);
    v[8]  = v[9];
    return v;
  endfunction

  function logic [31:0] haltsum0();
    logic [31:0] v;
    v = '0;
    for (int unsigned h = 0; h < view.num_harts(); h++) begin
      v[h] = !view.helper(h) && view.halted(h);
    end
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Abstract commands
  // ---------------------------------------------------------------------------------------------

  function void start_command(logic [31:0] command);
    logic [7:0] cmdtype;
    commands++;
    cmdtype         = command[31:24];
    busy            = 1'b1;
    cmd_err         = ErrNone;
    cmd_sets_data0  = 1'b0;
    cmd_data0_known = 1'b1;
    cmd_data0       = data0;
    cmd_data1       = data1;
    cmd_mem_write   = 1'b0;
    cmd_reg_write   = 1'b0;
    cmd_hart        = int'(hartsel);
    case (cmdtype)
      8'd0: access_register(command);
      8'd2: access_memory(command);
      default: cmd_err = ErrNotSupported;
    endcase
  endfunction

  function void access_register(logic [31:0] command);
    logic [ 2:0] aarsize;
    bit          postexec;
    bit          transfer;
    bit          is_write;
    logic [15:0] regno;
    logic [31:0] value;
    bit          known;
    bit          err;
    aarsize  = command[22:20];
    postexec = command[18];
    transfer = command[17];
    is_write = command[16];
    regno    = command[15:0];
    if ((aarsize != 3'd2) || postexec) begin
      cmd_err = ErrNotSupported;
      return;
    end
    if (!available(cmd_hart) || !view.halted(cmd_hart)) begin
      cmd_err = ErrHaltResume;
      return;
    end
    if (!transfer) return;
    if (regno > 16'h101F) begin
      cmd_err = ErrException;
      return;
    end
    if (is_write) begin
      // the write takes effect at the end of the command
      cmd_reg_write = 1'b1;
      cmd_regno     = regno;
      return;
    end
    view.reg_read(cmd_hart, regno, value, known, err);
    if (err) begin
      cmd_err = ErrException;
      return;
    end
    cmd_sets_data0  = 1'b1;
    cmd_data0       = value;
    cmd_data0_known = known;
  endfunction

  // The debug module document's address map: scratchpad, peripherals, fabric; else a hole.
  function bit mem_hole(logic [31:0] addr, int unsigned spm_bytes);
    if ((addr >= dl_pkg::SpmBase) && (addr < dl_pkg::SpmBase + spm_bytes)) return 1'b0;
    if ((addr >= dl_pkg::PeriphBase) && (addr < 32'h1030_0000)) return 1'b0;
    if (addr >= dl_pkg::FabricBase) return 1'b0;
    return 1'b1;
  endfunction

  int unsigned spm_bytes;

  function void access_memory(logic [31:0] command);
    logic        [ 2:0] aamsize;
    bit                 is_write;
    bit                 postinc;
    int unsigned        bytes;
    logic        [31:0] addr;
    logic        [31:0] value;
    bit                 known;
    bit                 err;
    aamsize  = command[22:20];
    postinc  = command[19];
    is_write = command[16];
    if (aamsize > 3'd2) begin
      cmd_err = ErrNotSupported;
      return;
    end
    bytes = 1 << aamsize;
    addr  = data1;
    if (((addr & (bytes - 1)) != 0) || mem_hole(addr, spm_bytes)) begin
      cmd_err = ErrBus;
      return;
    end
    if (is_write) begin
      // the write's error is the view's: decided now, applied to its memory at the end
      cmd_mem_write = 1'b1;
      cmd_addr      = addr;
      cmd_bytes     = bytes;
      err           = mem_write_err(addr);
    end else begin
      view.mem_read(addr, bytes, value, known, err);
      if (!err) begin
        cmd_sets_data0  = 1'b1;
        cmd_data0       = value & ((bytes == 4) ? 32'hffff_ffff : ((32'(1) << (8 * bytes)) - 1));
        cmd_data0_known = known;
      end
    end
    if (err) begin
      cmd_err       = ErrBus;
      cmd_mem_write = 1'b0;
      return;
    end
    if (postinc) cmd_data1 = data1 + 32'(bytes);
  endfunction

  // Whether a write to addr fails, asked of the view without writing (a write of 0 bytes).
  function bit mem_write_err(logic [31:0] addr);
    bit err;
    view.mem_write(addr, 0, '0, err);
    return err;
  endfunction

  // The test saw abstractcs.busy low after the command: its outcome enters the registers.
  function void command_done();
    bit err;
    if (!busy) return;
    busy = 1'b0;
    if (cmd_mem_write) begin
      view.mem_write(cmd_addr, cmd_bytes, data0, err);
    end
    if (cmd_reg_write) begin
      view.reg_write(cmd_hart, cmd_regno, data0, err);
      if (err) cmd_err = ErrException;
    end
    err_count[cmd_err]++;
    if (cmd_sets_data0) begin
      data0       = cmd_data0;
      data0_known = cmd_data0_known;
    end
    data1 = cmd_data1;
    if (cmderr == ErrNone) cmderr = cmd_err;
  endfunction
endclass
