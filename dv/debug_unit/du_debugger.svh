// du_debugger: the debugger of the debug module's unit bench: the APB agent on the module's APB
// port and the module's model (dl_debug_model over du_view). Every register access goes through
// dm_read / dm_write, which keep the model in step and compare every read with it; the protocol
// steps of the debug specification are built on them (select, halt, resume, command, register
// and memory access). A per-cycle process follows the harts for the model (resumeack) and notes
// when each hart's halted state last changed: dmstatus' hart bits and haltsum0 are compared only
// while stable for StableCycles core cycles, since the module reads them a crossing later.
class du_debugger #(
  int unsigned NumCores = 3
);
  localparam logic [6:0] RegData0 = 7'h04;
  localparam logic [6:0] RegData1 = 7'h05;
  localparam logic [6:0] RegDmControl = 7'h10;
  localparam logic [6:0] RegDmStatus = 7'h11;
  localparam logic [6:0] RegAbstractCs = 7'h16;
  localparam logic [6:0] RegCommand = 7'h17;
  localparam logic [6:0] RegHaltSum0 = 7'h40;
  localparam int unsigned StableCycles = 32;
  localparam int unsigned MaxPolls = 200;
  localparam logic [31:0] DmHaltReq = 32'h8000_0000;
  localparam logic [31:0] DmResumeReq = 32'h4000_0000;
  localparam logic [31:0] DmAckHaveReset = 32'h1000_0000;
  localparam logic [31:0] DmActive = 32'h0000_0001;
  localparam logic [31:0] CmdRegRead = 32'h0022_0000;  // aarsize 2, transfer
  localparam logic [31:0] CmdRegWrite = 32'h0023_0000;  // aarsize 2, transfer, write
  localparam logic [31:0] CmdMemRead = 32'h0200_0000;
  localparam logic [31:0] CmdMemWrite = 32'h0201_0000;
  localparam logic [31:0] CmdMemPostInc = 32'h0008_0000;

  virtual du_if #(NumCores)      vif;
  dl_apb_agent_pkg::dl_apb_cfg   apb_cfg;
  dl_apb_agent_pkg::dl_apb_agent apb;
  du_view #(NumCores)            view;
  dl_debug_model                 model;
  dl_common_tb_pkg::dl_tb_report rpt;
  longint                        changed     [NumCores];
  bit                            was_halted  [NumCores];
  longint                        ack_changed;
  int unsigned                   reads;
  int unsigned                   writes;

  function new(virtual dl_apb_if apb_vif, virtual du_if #(NumCores) vif, du_view#(NumCores) view,
               int unsigned spm_bytes);
    this.vif        = vif;
    this.view       = view;
    rpt             = new("debugger");
    apb_cfg         = new("apb");
    apb             = new(apb_vif, apb_cfg);
    model           = new(view);
    model.spm_bytes = spm_bytes;
    reads           = 0;
    writes          = 0;
    foreach (changed[h]) begin
      changed[h]    = 0;
      was_halted[h] = 1'b0;
    end
    ack_changed = 0;
  endfunction

  task start();
    fork
      apb.run();
      follow_harts();
    join_none
  endtask

  task follow_harts();
    forever begin
      bit pending;
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        model.reset();
        continue;
      end
      for (int unsigned h = 0; h < NumCores; h++) begin
        if (vif.halted[h] != was_halted[h]) changed[h] = vif.cycle;
        was_halted[h] = vif.halted[h];
      end
      pending = 1'b0;
      foreach (model.resume_pending[h]) pending |= model.resume_pending[h];
      model.update_harts();
      if (pending) ack_changed = vif.cycle;
    end
  endtask

  function bit hart_stable(int unsigned h);
    if (h >= NumCores) return 1'b1;
    return (vif.cycle - changed[h] >= StableCycles) && (vif.cycle - ack_changed >= StableCycles);
  endfunction

  function logic [31:0] addr_of(logic [6:0] regno);
    return {23'b0, regno, 2'b00};
  endfunction

  task dm_write(logic [6:0] regno, logic [31:0] value);
    logic [31:0] unused;
    bit          slverr;
    bit          aborted;
    apb.access(1'b1, addr_of(regno), value, unused, slverr, aborted, 4'($urandom_range(15)));
    writes++;
    rpt.check(!slverr && !aborted, $sformatf("write of debug register %h: PSLVERR", regno));
    model.write(addr_of(regno), value);
  endtask

  task dm_read(logic [6:0] regno, output logic [31:0] value);
    logic [31:0] want;
    logic [31:0] mask;
    bit          slverr;
    bit          aborted;
    apb.access(1'b0, addr_of(regno), 32'h0, value, slverr, aborted);
    reads++;
    rpt.check(!slverr && !aborted, $sformatf("read of debug register %h: PSLVERR", regno));
    if (regno == RegAbstractCs) begin
      // the module's busy bit is the time of the command: busy low ends it in the model
      if (!value[12]) model.command_done();
      else rpt.check(model.busy, $sformatf("abstractcs %h: busy without a command", value));
    end
    want = model.read(addr_of(regno), mask);
    if ((regno == RegDmStatus) && !hart_stable(int'(model.hartsel))) mask[17:8] = '0;
    if (regno == RegHaltSum0) begin
      for (int unsigned h = 0; h < NumCores; h++) if (!hart_stable(h)) mask[h] = 1'b0;
    end
    rpt.check((value & mask) === (want & mask), $sformatf(
              "debug register %h reads %h, the model expects %h (mask %h)", regno, value, want, mask
              ));
  endtask

  // An access outside the module's window: PSLVERR and no effect.
  task hole_access(logic [31:0] paddr, bit write);
    logic [31:0] value;
    bit          slverr;
    bit          aborted;
    apb.access(write, paddr, 32'hffff_ffff, value, slverr, aborted);
    rpt.check(slverr && !aborted, $sformatf("APB access at hole %h: no PSLVERR", paddr));
  endtask

  task wait_stable();
    repeat (StableCycles + 8) @(negedge vif.clk_i);
  endtask

  task poll_status(logic [31:0] mask, logic [31:0] want, string what);
    logic [31:0] value;
    bit          ok;
    ok = 1'b0;
    for (int unsigned i = 0; i < MaxPolls; i++) begin
      dm_read(RegDmStatus, value);
      if ((value & mask) == want) begin
        ok = 1'b1;
        break;
      end
      repeat (8) @(negedge vif.clk_i);
    end
    rpt.check(ok, $sformatf(
              "%s: dmstatus never matched %h under %h (last %h)", what, want, mask, value));
  endtask

  task select(int unsigned h);
    dm_write(RegDmControl, DmActive | (32'(h) << 16));
  endtask

  task halt(int unsigned h);
    dm_write(RegDmControl, DmHaltReq | DmActive | (32'(h) << 16));
    poll_status(32'h0000_0300, 32'h0000_0300, $sformatf("halt of hart %0d", h));
    dm_write(RegDmControl, DmActive | (32'(h) << 16));
  endtask

  task resume(int unsigned h);
    dm_write(RegDmControl, DmResumeReq | DmActive | (32'(h) << 16));
    poll_status(32'h0003_0c00, 32'h0003_0c00, $sformatf("resume of hart %0d", h));
  endtask

  // Waits until abstractcs.busy is low; returns cmderr.
  task wait_command(output logic [2:0] cmderr);
    logic [31:0] value;
    bit          done;
    done = 1'b0;
    for (int unsigned i = 0; i < MaxPolls; i++) begin
      dm_read(RegAbstractCs, value);
      if (!value[12]) begin
        done = 1'b1;
        break;
      end
    end
    rpt.check(done, "abstract command still busy after the poll limit");
    cmderr = value[10:8];
  endtask

  // Runs a command: its cmderr must be the model's and the test's; clears cmderr.
  task command(logic [31:0] cmd, input logic [2:0] want = 3'd0);
    logic [2:0] cmderr;
    dm_write(RegCommand, cmd);
    wait_command(cmderr);
    rpt.check(cmderr == want, $sformatf(
              "command %h: cmderr %0d, the test expects %0d", cmd, cmderr, want));
    if (cmderr != 0) dm_write(RegAbstractCs, 32'h0000_0700);
  endtask

  task reg_read(logic [15:0] regno, input logic [2:0] want = 3'd0);
    logic [31:0] value;
    command(CmdRegRead | 32'(regno), want);
    dm_read(RegData0, value);
  endtask

  task reg_write(logic [15:0] regno, logic [31:0] value, input logic [2:0] want = 3'd0);
    dm_write(RegData0, value);
    command(CmdRegWrite | 32'(regno), want);
  endtask

  task mem_read(logic [31:0] addr, int unsigned size, bit postinc = 1'b0, logic [2:0] want = 3'd0);
    logic [31:0] value;
    dm_write(RegData1, addr);
    command(CmdMemRead | (32'(size) << 20) | (postinc ? CmdMemPostInc : 32'h0), want);
    dm_read(RegData0, value);
    dm_read(RegData1, value);
  endtask

  task mem_write(logic [31:0] addr, int unsigned size, logic [31:0] value, bit postinc = 1'b0,
                 logic [2:0] want = 3'd0);
    dm_write(RegData1, addr);
    dm_write(RegData0, value);
    command(CmdMemWrite | (32'(size) << 20) | (postinc ? CmdMemPostInc : 32'h0), want);
    dm_read(RegData1, value);
  endtask
endclass
