// du_view: what the debug module's model needs from the rest of the bench (dl_debug_view): the
// harts' state from the interface, and the test's own expectation of every hart register and
// memory byte that commands reach, kept apart from the hart and bus models' storage. A register
// or memory write that the model applies at the end of a command is compared with what the
// module wrote into the models.
class du_view #(
  int unsigned NumCores = 3
) extends dl_debug_view;
  virtual du_if #(NumCores)             vif;
  du_harts #(NumCores)                  harts;
  du_bus                                bus;
  dl_common_tb_pkg::dl_tb_report        rpt;
  logic                          [31:0] exp_regs     [NumCores][logic          [15:0]];
  logic                          [ 7:0] exp_mem[logic                 [31:0]];

  function new(virtual du_if #(NumCores) vif, du_harts#(NumCores) harts, du_bus bus);
    this.vif   = vif;
    this.harts = harts;
    this.bus   = bus;
    rpt        = new("view");
    // the harts' registers as they come out of reset: the test knows them
    for (int unsigned h = 0; h < NumCores; h++) exp_regs[h] = harts.regs[h];
  endfunction

  virtual function int unsigned num_harts();
    return NumCores;
  endfunction
  virtual function bit helper(int unsigned h);
    return (h < NumCores) && vif.core_helper[h];
  endfunction
  virtual function bit halted(int unsigned h);
    return (h < NumCores) && vif.halted[h];
  endfunction
  virtual function bit held(int unsigned h);
    return (h < NumCores) && vif.core_held[h];
  endfunction

  virtual function void reg_read(int unsigned h, logic [15:0] regno, output logic [31:0] value,
                                 output bit known, output bit err);
    known = 1'b1;
    err   = !exp_regs[h].exists(regno);
    value = err ? '0 : exp_regs[h][regno];
  endfunction

  virtual function void reg_write(int unsigned h, logic [15:0] regno, logic [31:0] value,
                                  output bit err);
    err = !exp_regs[h].exists(regno);
    if (err) return;
    if (regno != 16'h1000) exp_regs[h][regno] = value;
    rpt.check(
      harts.regs[h][regno] === exp_regs[h][regno], $sformatf(
      "hart %0d register %h holds %h after a write of %h", h, regno, harts.regs[h][regno], value));
  endfunction

  function bit mem_err(logic [31:0] addr);
    if ((addr >= dl_pkg::PeriphBase) && (addr < dl_pkg::FabricBase))
      return addr[19:12] >= bus.ErrPage;
    return addr >= bus.ErrFabric;
  endfunction

  function logic [7:0] byte_at(logic [31:0] addr);
    if (!exp_mem.exists(addr)) exp_mem[addr] = du_init_byte(addr);
    return exp_mem[addr];
  endfunction

  virtual function void mem_read(logic [31:0] addr, int unsigned bytes, output logic [31:0] value,
                                 output bit known, output bit err);
    known = 1'b1;
    err   = mem_err(addr);
    value = '0;
    if (err) return;
    for (int unsigned b = 0; b < bytes; b++) value[8*b+:8] = byte_at(addr + b);
  endfunction

  virtual function void mem_write(logic [31:0] addr, int unsigned bytes, logic [31:0] value,
                                  output bit err);
    err = mem_err(addr);
    if (err) return;
    for (int unsigned b = 0; b < bytes; b++) begin
      exp_mem[addr+b] = value[8*b+:8];
      rpt.check(
        bus.byte_at(addr + b) === exp_mem[addr+b], $sformatf(
        "memory byte %h holds %h after a write of %h", addr + b, bus.byte_at(addr + b), value));
    end
  endfunction
endclass
