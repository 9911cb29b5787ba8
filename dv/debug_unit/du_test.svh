// du_test: the debug module's unit test, directed steps then random ones, every read compared
// with the model (du_debugger). Steps: the registers out of reset and after activation, an APB
// hole; per hart: havereset acknowledged, halt, abstract register writes and reads of GPRs and
// CSRs (x0 included), the command errors (unsupported size, postexec, command type, a register
// that does not exist, a running hart), transfer = 0, resume; the busy rules with a command held
// by the hart's register port; memory commands of every size on the scratchpad, the register bus
// and the fabric, with postincrement, misaligned addresses, holes and error answers; a helper
// (unavailable) and a held hart; dmactive = 0. Then +ops random operations on random harts.
class du_test #(
  int unsigned NumCores = 3
);
  localparam logic [15:0] Gpr = 16'h1000;
  localparam logic [31:0] SpmLo = dl_pkg::SpmBase;
  localparam logic [31:0] FabLo = 32'h8000_4000;
  localparam logic [31:0] RegLo = dl_pkg::PeriphBase + 32'h0000_2000;
  // every implemented register and one that is not (0x20)
  localparam logic [6:0] Regs[11] = '{
    7'h04,
    7'h05,
    7'h10,
    7'h11,
    7'h12,
    7'h16,
    7'h17,
    7'h18,
    7'h38,
    7'h40,
    7'h20
  };

  virtual du_if #(NumCores) vif;
  du_harts #(NumCores)      harts;
  du_bus                    bus;
  du_debugger #(NumCores)   dbg;
  int unsigned              spm_bytes;

  function new(virtual du_if #(NumCores) vif, du_harts#(NumCores) harts, du_bus bus,
               du_debugger#(NumCores) dbg, int unsigned spm_bytes);
    this.vif       = vif;
    this.harts     = harts;
    this.bus       = bus;
    this.dbg       = dbg;
    this.spm_bytes = spm_bytes;
  endfunction

  task read_all();
    logic [31:0] value;
    foreach (Regs[i]) dbg.dm_read(Regs[i], value);
  endtask

  function logic [15:0] some_reg();
    case ($urandom_range(
      3
    ))
      0: return 16'h07b0;
      1: return 16'h0341;
      default: return Gpr + 16'($urandom_range(31));
    endcase
  endfunction

  task hart_steps(int unsigned h);
    logic [31:0] value;
    dbg.select(h);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_write(dbg.RegDmControl, dbg.DmAckHaveReset | dbg.DmActive | (32'(h) << 16));
    dbg.dm_read(dbg.RegDmStatus, value);
    // a register command to a running hart
    dbg.reg_read(Gpr + 5, 3'd4);
    dbg.halt(h);
    dbg.wait_stable();
    dbg.dm_read(dbg.RegHaltSum0, value);
    for (int unsigned i = 0; i < 6; i++) dbg.reg_write(some_reg(), $urandom);
    dbg.reg_write(Gpr, 32'hdead_beef);
    dbg.reg_read(Gpr);
    for (int unsigned r = 1; r < 32; r += 3) dbg.reg_read(Gpr + 16'(r));
    dbg.reg_read(16'h07b0);
    dbg.reg_read(16'h0341);
    dbg.reg_read(16'h0300);
    // errors: a CSR the hart does not have, beyond the GPRs, aarsize, postexec, command type
    dbg.reg_read(16'h07a5, 3'd3);
    dbg.reg_write(16'h1020, 32'h1234, 3'd3);
    dbg.command(32'h0032_1001, 3'd2);
    dbg.command(32'h0026_1001, 3'd2);
    dbg.command(32'h0100_0000, 3'd2);
    dbg.command(32'h0300_0000, 3'd2);
    // transfer = 0: only the checks
    dbg.command(32'h0020_1003);
    dbg.dm_read(dbg.RegData0, value);
    dbg.resume(h);
    dbg.wait_stable();
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_read(dbg.RegHaltSum0, value);
  endtask

  // A command held by the hart's register port: writes and reads of the registers that the
  // busy rules cover set cmderr = 1; others are read and written normally.
  task busy_steps(int unsigned h);
    logic [31:0] value;
    logic [ 2:0] cmderr;
    dbg.halt(h);
    harts.ready_pct = 0;
    dbg.dm_write(dbg.RegCommand, dbg.CmdRegRead | 32'(Gpr + 7));
    dbg.dm_read(dbg.RegAbstractCs, value);
    dbg.dm_write(dbg.RegData0, 32'h5555_aaaa);
    dbg.dm_read(dbg.RegAbstractCs, value);
    dbg.dm_read(dbg.RegData1, value);
    dbg.dm_write(dbg.RegCommand, dbg.CmdRegRead | 32'(Gpr + 8));
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_read(dbg.RegHaltSum0, value);
    harts.ready_pct = 60;
    dbg.wait_command(cmderr);
    dbg.rpt.check(cmderr == 3'd1, $sformatf("busy rules: cmderr %0d, not 1", cmderr));
    dbg.dm_read(dbg.RegData0, value);
    // cmderr != 0: a command does nothing
    dbg.dm_write(dbg.RegCommand, dbg.CmdRegRead | 32'(Gpr + 9));
    dbg.wait_command(cmderr);
    dbg.dm_write(dbg.RegAbstractCs, 32'h0000_0700);
    dbg.dm_read(dbg.RegAbstractCs, value);
    dbg.reg_read(Gpr + 9);
    dbg.resume(h);
  endtask

  task mem_steps();
    logic [31:0] a;
    for (int unsigned size = 0; size < 3; size++) begin
      a = SpmLo + 32'($urandom_range(spm_bytes / 4 - 4) * 4);
      dbg.mem_write(a, size, $urandom);
      dbg.mem_write(a + 4 + (1 << size), size, $urandom);
      dbg.mem_read(a, 2);
      dbg.mem_read(a + 4, 2);
      dbg.mem_read(a + 4 + (1 << size), size);
      dbg.mem_write(RegLo + 32'($urandom_range(63) * 4), size, $urandom);
      dbg.mem_write(FabLo + 32'($urandom_range(63) * 4), size, $urandom, 1'b1);
      dbg.mem_read(FabLo + 32'($urandom_range(63) * 4), size, 1'b1);
      dbg.mem_read(RegLo + 32'($urandom_range(63) * 4), size);
      // misaligned
      if (size != 0) dbg.mem_read(SpmLo + 1, size, 1'b0, 3'd5);
    end
    // postincrement across consecutive words
    dbg.mem_write(SpmLo + 32'h40, 2, $urandom, 1'b1);
    for (int unsigned i = 0; i < 4; i++) begin
      logic [31:0] v;
      dbg.dm_write(dbg.RegData0, $urandom);
      dbg.command(dbg.CmdMemWrite | (32'd2 << 20) | dbg.CmdMemPostInc);
      dbg.dm_read(dbg.RegData1, v);
    end
    dbg.mem_read(SpmLo + 32'h40, 2, 1'b1);
    dbg.mem_read(SpmLo + 32'h44, 2, 1'b1);
    // error answers, holes, sizes
    dbg.mem_read(dl_pkg::PeriphBase + {12'(bus.ErrPage), 12'h010}, 2, 1'b0, 3'd5);
    dbg.mem_write(bus.ErrFabric + 32'h100, 2, $urandom, 1'b0, 3'd5);
    dbg.mem_read(32'h0000_1000, 2, 1'b0, 3'd5);
    dbg.mem_read(SpmLo + spm_bytes, 2, 1'b0, 3'd5);
    dbg.mem_read(SpmLo, 3, 1'b0, 3'd2);
  endtask

  // Core 1 a helper of the pair (0, 1); core 2 held.
  task group_steps();
    logic [31:0] value;
    vif.core_helper[1] = 1'b1;
    vif.core_held[2]   = 1'b1;
    dbg.wait_stable();
    dbg.select(1);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.dm_write(dbg.RegDmControl, dbg.DmHaltReq | dbg.DmActive | (32'd1 << 16));
    dbg.wait_stable();
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.rpt.check(!vif.halted[1], "a helper halted");
    dbg.select(1);
    dbg.reg_read(Gpr + 1, 3'd4);
    dbg.select(2);
    dbg.dm_read(dbg.RegDmStatus, value);
    dbg.select(NumCores);
    dbg.dm_read(dbg.RegDmStatus, value);
    vif.core_helper[1] = 1'b0;
    vif.core_held[2]   = 1'b0;
    dbg.wait_stable();
    dbg.select(2);
    dbg.dm_read(dbg.RegDmStatus, value);
  endtask

  task random_steps(int unsigned ops);
    logic [31:0] value;
    int unsigned h;
    for (int unsigned i = 0; i < ops; i++) begin
      h = $urandom_range(NumCores - 1);
      case ($urandom_range(
        5
      ))
        0: begin
          dbg.halt(h);
          repeat ($urandom_range(3, 1)) dbg.reg_write(some_reg(), $urandom);
          repeat ($urandom_range(3, 1)) dbg.reg_read(some_reg());
          dbg.resume(h);
        end
        1: dbg.mem_write(SpmLo + 32'($urandom_range(spm_bytes / 4 - 1) * 4), 2, $urandom);
        2: dbg.mem_read(SpmLo + 32'($urandom_range(spm_bytes / 4 - 1) * 4), 2);
        3: dbg.mem_read(FabLo + 32'($urandom_range(15) * 4), $urandom_range(2) & 2);
        4: begin
          dbg.select(h);
          dbg.wait_stable();
          dbg.dm_read(dbg.RegDmStatus, value);
        end
        default: dbg.dm_read(Regs[$urandom_range(10)], value);
      endcase
    end
  endtask

  task run(int unsigned ops);
    logic [31:0] value;
    read_all();
    dbg.hole_access(32'h0000_0200, 1'b0);
    dbg.hole_access(32'h0001_0044, 1'b1);
    // registers ignore writes while dmactive is 0
    dbg.dm_write(dbg.RegData0, 32'h1111_2222);
    dbg.dm_read(dbg.RegData0, value);
    dbg.dm_write(dbg.RegDmControl, dbg.DmActive);
    dbg.wait_stable();
    read_all();
    for (int unsigned h = 0; h < NumCores; h++) hart_steps(h);
    busy_steps(NumCores - 1);
    mem_steps();
    group_steps();
    random_steps(ops);
    // dmactive = 0: back to the reset values
    dbg.dm_write(dbg.RegDmControl, 32'h0);
    read_all();
    dbg.dm_write(dbg.RegDmControl, dbg.DmActive);
    read_all();
  endtask
endclass
