// top_debugger: the debugger of the top-level debug tests: the APB agent on the debug port and
// the debug module's model (dl_debug_model over a top_debug_view). Every register access goes
// through dm_read / dm_write, which keep the model in step and compare every read with it;
// the steps of the debug specification's protocol are built on them: select a hart, halt and
// resume it (polling dmstatus), run an abstract command and wait until busy falls (polling
// abstractcs), read and write a register or memory. A per-cycle process follows the harts for
// the model (resumeack) and notes when each hart's halted state last changed: dmstatus' halted,
// running and resumeack bits are compared only while they have been stable for StableCycles
// core cycles, since the register is read a crossing later than the cores are seen.
class top_debugger;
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
  localparam int unsigned StableCycles = 64;
  localparam int unsigned MaxPolls = 200;
  // dmcontrol fields
  localparam logic [31:0] DmHaltReq = 32'h8000_0000;
  localparam logic [31:0] DmResumeReq = 32'h4000_0000;
  localparam logic [31:0] DmAckHaveReset = 32'h1000_0000;
  localparam logic [31:0] DmActive = 32'h0000_0001;
  // command encodings: access register (type 0), access memory (type 2)
  localparam logic [31:0] CmdRegRead = 32'h0022_0000;  // aarsize 2, transfer
  localparam logic [31:0] CmdRegWrite = 32'h0023_0000;  // aarsize 2, transfer, write
  localparam logic [31:0] CmdMemRead = 32'h0200_0000;
  localparam logic [31:0] CmdMemWrite = 32'h0201_0000;
  localparam logic [31:0] CmdMemPostInc = 32'h0008_0000;

  top_cfg                        cfg;
  top_env                        env;
  virtual top_ctrl_if            ctrl;
  dl_apb_agent_pkg::dl_apb_cfg   apb_cfg;
  dl_apb_agent_pkg::dl_apb_agent apb;
  top_debug_view                 view;
  dl_debug_model                 model;
  dl_common_tb_pkg::dl_tb_report rpt;
  longint                        changed     [dl_pkg::MaxCores];
  bit                            was_halted  [dl_pkg::MaxCores];
  longint                        ack_changed;
  int unsigned                   reads;
  int unsigned                   writes;
  int unsigned                   slverrs;
  bit                            trace;
  // an access aborted by a reset is an error unless the test resets under traffic
  bit                            abort_ok;
  int unsigned                   aborts;

  function new(top_cfg cfg, top_env env, virtual top_inject_if inj);
    this.cfg        = cfg;
    this.env        = env;
    ctrl            = env.ctrl;
    rpt             = new("debugger");
    apb_cfg         = new("apb");
    apb             = new(top_vifs::apb, apb_cfg);
    view            = new(cfg, env, inj);
    model           = new(view);
    model.spm_bytes = cfg.spm_bytes;
    reads           = 0;
    writes          = 0;
    slverrs         = 0;
    trace           = $test$plusargs("apb_trace");
    abort_ok        = 1'b0;
    aborts          = 0;
    for (int unsigned h = 0; h < dl_pkg::MaxCores; h++) begin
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
      @(negedge ctrl.clk_core_i);
      if (ctrl.rst_n !== 1'b1) begin
        model.reset();
        continue;
      end
      for (int unsigned h = 0; h < cfg.num_cores; h++) begin
        bit now;
        now = view.halted(h);
        if (now != was_halted[h]) changed[h] = ctrl.cycle;
        was_halted[h] = now;
      end
      begin
        bit pending;
        pending = 1'b0;
        foreach (model.resume_pending[h]) pending |= model.resume_pending[h];
        model.update_harts();
        if (pending) ack_changed = ctrl.cycle;
      end
    end
  endtask

  function bit hart_stable(int unsigned h);
    if (h >= cfg.num_cores) return 1'b1;
    return (ctrl.cycle - changed[h] >= StableCycles) && (ctrl.cycle - ack_changed >= StableCycles);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register access, compared with the model
  // ---------------------------------------------------------------------------------------------

  function logic [31:0] addr_of(logic [6:0] regno);
    return {23'b0, regno, 2'b00};
  endfunction

  task apb_write(logic [31:0] paddr, logic [31:0] value, output bit slverr, output bit aborted);
    logic [31:0] unused;
    apb.access(1'b1, paddr, value, unused, slverr, aborted, 4'($urandom_range(15)));
    writes++;
    if (slverr) slverrs++;
  endtask

  task dm_write(logic [6:0] regno, logic [31:0] value);
    bit slverr;
    bit aborted;
    // the register as the module has it when the write arrives (a busy rule depends on it)
    apb_write(addr_of(regno), value, slverr, aborted);
    if (trace) begin
      $display("[%0d] debugger: write %h <- %h%s", ctrl.cycle, regno, value,
               aborted ? " (aborted)" : "");
    end
    if (aborted) begin
      note_abort($sformatf("write of debug register %h", regno));
      return;
    end
    rpt.check(!slverr, $sformatf("write of debug register %h: PSLVERR", regno));
    model.write(addr_of(regno), value);
  endtask

  // A read compared with the model; dmstatus' hart bits only where the hart has been stable.
  task dm_read(logic [6:0] regno, output logic [31:0] value);
    logic [31:0] want;
    logic [31:0] mask;
    bit          slverr;
    bit          aborted;
    apb.access(1'b0, addr_of(regno), 32'h0, value, slverr, aborted);
    reads++;
    if (aborted) begin
      note_abort($sformatf("read of debug register %h", regno));
      return;
    end
    rpt.check(!slverr, $sformatf("read of debug register %h: PSLVERR", regno));
    if (regno == RegAbstractCs) begin
      // the module's busy bit is the time of the command: busy low ends it in the model
      if (!value[12]) model.command_done();
      else rpt.check(model.busy, $sformatf("abstractcs %h: busy without a command", value));
    end
    want = model.read(addr_of(regno), mask);
    if (trace) begin
      $display("[%0d] debugger: read %h -> %h (model %h mask %h)", ctrl.cycle, regno, value, want,
               mask);
    end
    if ((regno == RegDmStatus) && !hart_stable(int'(model.hartsel))) mask[17:8] = '0;
    if (regno == RegHaltSum0) begin
      for (int unsigned h = 0; h < cfg.num_cores; h++) begin
        if (!hart_stable(h)) mask[h] = 1'b0;
      end
    end
    rpt.check((value & mask) === (want & mask), $sformatf(
              "debug register %h reads %h, the model expects %h (mask %h)", regno, value, want, mask
              ));
  endtask

  function void note_abort(string what);
    aborts++;
    if (!abort_ok) rpt.error({what, ": aborted by a reset"});
  endfunction

  // An access outside the module's window: PSLVERR and no effect.
  task hole_access(logic [31:0] paddr, bit write);
    logic [31:0] value;
    bit          slverr;
    bit          aborted;
    apb.access(write, paddr, 32'hffff_ffff, value, slverr, aborted);
    if (aborted) begin
      note_abort($sformatf("access of hole %h", paddr));
      return;
    end
    rpt.check(slverr, $sformatf("APB %s at hole %h: no PSLVERR", write ? "write" : "read", paddr));
    if (slverr) slverrs++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Protocol steps
  // ---------------------------------------------------------------------------------------------

  task activate();
    dm_write(RegDmControl, DmActive);
  endtask

  task select(int unsigned h);
    dm_write(RegDmControl, DmActive | (32'(h) << 16));
  endtask

  // Polls dmstatus until (value & mask) == want; an error after MaxPolls reads.
  task poll_status(logic [31:0] mask, logic [31:0] want, string what, output bit ok,
                   input int unsigned polls = MaxPolls);
    logic [31:0] value;
    ok = 1'b0;
    for (int unsigned i = 0; i < polls; i++) begin
      dm_read(RegDmStatus, value);
      if ((value & mask) == want) begin
        ok = 1'b1;
        break;
      end
      repeat (8) @(posedge ctrl.clk_core_i);
    end
    rpt.check(ok, $sformatf(
              "%s: dmstatus never matched %h under %h (last %h)", what, want, mask, value));
  endtask

  // Halts hart h: haltreq until allhalted, then haltreq off (the hart stays halted).
  task halt(int unsigned h, output bit ok);
    dm_write(RegDmControl, DmHaltReq | DmActive | (32'(h) << 16));
    poll_status(32'h0000_0300, 32'h0000_0300, $sformatf("halt of hart %0d", h), ok);
    dm_write(RegDmControl, DmActive | (32'(h) << 16));
  endtask

  // Resumes hart h and waits for allresumeack and allrunning (or, when expect_halt, for the
  // hart to halt again: a step or a trigger).
  task resume(int unsigned h, output bit ok, input bit expect_halt = 1'b0,
              input int unsigned polls = MaxPolls);
    dm_write(RegDmControl, DmResumeReq | DmActive | (32'(h) << 16));
    if (expect_halt) begin
      poll_status(32'h0003_0300, 32'h0003_0300, $sformatf("resume to a halt of hart %0d", h), ok,
                  polls);
    end else begin
      poll_status(32'h0003_0000, 32'h0003_0000, $sformatf("resume of hart %0d", h), ok);
    end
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

  // Runs a command and returns its cmderr, checked against the model's; clears cmderr.
  task command(logic [31:0] cmd, output logic [2:0] cmderr, input logic [2:0] want = 3'd0);
    dm_write(RegCommand, cmd);
    wait_command(cmderr);
    rpt.check(cmderr == want, $sformatf(
              "command %h: cmderr %0d, the test expects %0d", cmd, cmderr, want));
    if (cmderr != 0) dm_write(RegAbstractCs, 32'h0000_0700);
  endtask

  // Register regno of the selected hart into value (compared with the model through data0).
  task reg_read(logic [15:0] regno, output logic [31:0] value, input logic [2:0] want = 3'd0);
    logic [2:0] err;
    command(CmdRegRead | 32'(regno), err, want);
    dm_read(RegData0, value);
  endtask

  task reg_write(logic [15:0] regno, logic [31:0] value, input logic [2:0] want = 3'd0);
    logic [2:0] err;
    dm_write(RegData0, value);
    command(CmdRegWrite | 32'(regno), err, want);
  endtask

  task mem_read(logic [31:0] addr, int unsigned size, output logic [31:0] value,
                input bit postinc = 1'b0, input logic [2:0] want = 3'd0);
    dm_write(RegData1, addr);
    mem_read_here(size, value, postinc, want);
  endtask

  // A read at data1 as it stands (after a postincrement); data1 is read and compared after it.
  task mem_read_here(int unsigned size, output logic [31:0] value, input bit postinc = 1'b0,
                     input logic [2:0] want = 3'd0);
    logic [ 2:0] err;
    logic [31:0] addr;
    command(CmdMemRead | (32'(size) << 20) | (postinc ? CmdMemPostInc : 32'h0), err, want);
    dm_read(RegData0, value);
    dm_read(RegData1, addr);
  endtask

  task mem_write(logic [31:0] addr, int unsigned size, logic [31:0] value, input bit postinc = 1'b0,
                 input logic [2:0] want = 3'd0);
    dm_write(RegData1, addr);
    mem_write_here(size, value, postinc, want);
  endtask

  task mem_write_here(int unsigned size, logic [31:0] value, input bit postinc = 1'b0,
                      input logic [2:0] want = 3'd0);
    logic [ 2:0] err;
    logic [31:0] addr;
    dm_write(RegData0, value);
    command(CmdMemWrite | (32'(size) << 20) | (postinc ? CmdMemPostInc : 32'h0), err, want);
    dm_read(RegData1, addr);
  endtask

  function string stats();
    return $sformatf(
      "debugger: %0d reads, %0d writes, %0d PSLVERR, %0d commands; %s",
      reads,
      writes,
      slverrs,
      model.commands,
      apb.stats()
    );
  endfunction
endclass
