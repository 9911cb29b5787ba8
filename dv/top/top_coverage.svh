// top_coverage: functional coverage of the top level, sampled in the environment.
//   cg_host         every host burst on the slave port when it completes (a listener of the AXI
//                   master agent): read or write, burst type, length, size, target region of
//                   the slave window, response (the worst beat of a read)
//   cg_core_access  every committed or trapped load, store, AMO and LR/SC of every core, from
//                   its commit trace: core, kind, target region of the core view, faulted or not.
//                   The trace gives the address of committed stores only, so the address is
//                   computed here from the instruction and a copy of the register file kept
//                   from the trace's register writes (exact once crt0 has written every
//                   register; an access whose base register is not yet known is not sampled)
//   cg_fault        every trap of every core: cause and the region of the faulting address (the
//                   PC for instruction faults)
//   cg_debug_*      the debug module (debug module document), decoded here from every completed
//                   APB access (dl_apb_if): each abstract command at its end (the first
//                   abstractcs read with busy = 0 after it, or at once when it was ignored):
//                   its type (cg_debug_cmd), register commands by register class, direction and
//                   cmderr (cg_debug_reg), memory commands by size, direction, region of data1,
//                   postincrement and cmderr (cg_debug_mem); every cmderr value read
//                   (cg_debug_cmderr); halt, resume and step requests by the kind of the selected
//                   hart, independent or the main core of a pair or triple, from the cores'
//                   hart-ID inputs (cg_debug_run), requests to helpers and nonexistent harts
//                   (cg_debug_absent); dcsr.cause of every dcsr read (cg_debug_cause); every
//                   tdata1 write by trigger and match (cg_debug_trigger)
//   cg_rec_*        the rapid recovery unit (rapid recovery document), from every step of the
//                   recovery controller model (top_recovery_model calls sample_recovery), which
//                   the recovery tracker checks against the unit's ports in the same cycle: each
//                   sequence start by trigger kind and phase (first, restart in the restore
//                   beats, restart while the log replays; cg_rec_trigger), correctable and
//                   uncorrectable backup words found by the check by mode (cg_rec_words), every
//                   state entered (cg_rec_state) and the state a held group came from
//                   (cg_rec_held), each drain by what it waited for (nothing, an outstanding
//                   access, a parked blocking read withdrawn: top_unit_if's park and withdraw of
//                   the main slot; cg_rec_drain) and the outvoted member held alone and the
//                   quiesced majority (cg_rec_triple); the split-lock lock sequence from the
//                   redundancy unit's boundary (cg_rec_lock: a group of started cores formed,
//                   its members restored, aborted without a restore, split again)
// The bins go into the run's coverage file (built with --coverage-user); nothing here passes or
// fails a test.
typedef class top_group_base;

class top_coverage extends dl_axi_master_pkg::dl_axi_master_listener;
  typedef enum int unsigned {
    HostSpm  = 0,
    HostRegs = 1,
    HostHole = 2
  } host_target_e;

  typedef enum int unsigned {
    AccLoad  = 0,
    AccStore = 1,
    AccAmo   = 2,
    AccLrSc  = 3,
    AccNone  = 4
  } access_kind_e;

  typedef enum int unsigned {
    TgtOwnSpm   = 0,
    TgtOtherSpm = 1,
    TgtPeriph   = 2,
    TgtFabric   = 3,
    TgtHole     = 4
  } core_target_e;

  // debug: command types, register-command classes, target kinds, requests
  typedef enum int unsigned {
    CmdReg     = 0,
    CmdMem     = 1,
    CmdMemSize = 2,
    CmdQuick   = 3,
    CmdOther   = 4
  } dbg_cmd_e;

  typedef enum int unsigned {
    RegGpr        = 0,
    RegCsr        = 1,
    RegAbove      = 2,
    RegNoTransfer = 3,
    RegBadSize    = 4,
    RegPostexec   = 5
  } dbg_reg_e;

  typedef enum int unsigned {
    HartIndep  = 0,
    HartPair   = 1,
    HartTriple = 2
  } dbg_hart_e;

  typedef enum int unsigned {
    OpHalt      = 0,
    OpResume    = 1,
    OpStep      = 2,
    OpHaltBoth  = 3
  } dbg_op_e;

  typedef enum int unsigned {
    MatchExecute = 0,
    MatchLoad    = 1,
    MatchStore   = 2,
    MatchOff     = 3
  } dbg_match_e;

  // recovery: trigger kinds and phases, drain kinds, lock outcomes
  typedef enum int unsigned {
    TrigDual       = 0,
    TrigOutvote    = 1,
    TrigNoMajority = 2,
    TrigReplay     = 3,
    TrigResync     = 4
  } rec_trigger_e;

  typedef enum int unsigned {
    PhaseFirst   = 0,
    PhaseRestore = 1,
    PhaseReplay  = 2
  } rec_phase_e;

  typedef enum int unsigned {
    DrainNothing     = 0,
    DrainOutstanding = 1,
    DrainWithdraw    = 2
  } rec_drain_e;

  typedef enum int unsigned {
    LockRestored = 0,
    LockAborted  = 1,
    LockSplit    = 2
  } rec_lock_e;

  // the recovery controller's states (rapid recovery document, Sequence controller)
  localparam int unsigned RecIdle = 0;
  localparam int unsigned RecDrain = 1;
  localparam int unsigned RecRestore = 3;
  localparam int unsigned RecSwWait = 4;
  localparam int unsigned RecSwReload = 5;
  localparam int unsigned RecHeld = 6;

  // debug module register numbers and CSR numbers (debug module document, Registers)
  localparam logic [6:0] DmData0 = 7'h04;
  localparam logic [6:0] DmData1 = 7'h05;
  localparam logic [6:0] DmControl = 7'h10;
  localparam logic [6:0] DmAbstractcs = 7'h16;
  localparam logic [6:0] DmCommand = 7'h17;
  localparam logic [15:0] RegnoDcsr = 16'h07b0;
  localparam logic [15:0] RegnoTselect = 16'h07a0;
  localparam logic [15:0] RegnoTdata1 = 16'h07a1;

  static top_coverage inst;

  top_cfg        cfg;
  logic   [31:0] regs     [dl_pkg::MaxCores][32];
  bit            reg_known[dl_pkg::MaxCores][32];
  virtual top_inject_if inj;

  // the debugger's view, rebuilt from the APB accesses
  bit            dm_active;
  int unsigned   dm_hartsel;
  logic   [31:0] dm_data0;
  logic   [31:0] dm_data1;
  logic   [2:0]  dm_cmderr;
  bit            cmd_pending;
  logic   [31:0] cmd_word;
  int unsigned   cmd_hart;
  logic   [31:0] cmd_data0;
  logic   [31:0] cmd_data1;
  bit            dcsr_read_done;
  bit            step_armed[dl_pkg::MaxCores];
  logic   [31:0] tselect   [dl_pkg::MaxCores];
  // the recovery view: a drain sampled, the lock sequence of each group slot
  bit            drain_sampled[dl_pkg::MaxCores];
  bit            drain_withdraw[dl_pkg::MaxCores];
  logic   [7:0]  lock_helpers [dl_pkg::MaxCores];
  bit            lock_forming [dl_pkg::MaxCores];
  bit            lock_restored[dl_pkg::MaxCores];

  covergroup cg_host with function sample (
    bit is_write,
    logic [1:0] burst,
    int unsigned len,
    int unsigned size,
    int unsigned target,
    logic [1:0] resp
  );
    cp_kind: coverpoint is_write {bins read = {0}; bins write = {1};}
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_len: coverpoint len {
      bins single = {0};
      bins up_to_4 = {[1 : 3]};
      bins up_to_16 = {[4 : 15]};
      bins longer = {[16 : 255]};
    }
    cp_size: coverpoint size {
      bins byte_size = {0}; bins half_size = {1}; bins word_size = {2}; bins dword_size = {3};
    }
    cp_target: coverpoint target {
      bins scratchpad = {HostSpm}; bins registers = {HostRegs}; bins hole = {HostHole};
    }
    cp_resp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    x_kind_resp: cross cp_kind, cp_resp;
    x_kind_target: cross cp_kind, cp_target;
    x_burst_resp: cross cp_burst, cp_resp;
  endgroup

  covergroup cg_core_access with function sample (
    int unsigned core, int unsigned kind, int unsigned target, bit fault
  );
    cp_core: coverpoint core {
      bins core0 = {0};
      bins core1 = {1};
      bins core2 = {2};
      bins core3 = {3};
      bins core4 = {4};
      bins core5 = {5};
    }
    cp_kind: coverpoint kind {
      bins load = {AccLoad}; bins store = {AccStore}; bins amo = {AccAmo}; bins lr_sc = {AccLrSc};
    }
    cp_target: coverpoint target {
      bins own_scratchpad = {TgtOwnSpm};
      bins other_scratchpad = {TgtOtherSpm};
      bins peripherals = {TgtPeriph};
      bins fabric = {TgtFabric};
      bins hole = {TgtHole};
    }
    cp_fault: coverpoint fault {bins completed = {0}; bins faulted = {1};}
    x_kind_target: cross cp_kind, cp_target;
    x_target_fault: cross cp_target, cp_fault;
  endgroup

  covergroup cg_fault with function sample (int unsigned cause, int unsigned target);
    cp_cause: coverpoint cause {
      bins instr_misaligned = {0};
      bins instr_access = {1};
      bins illegal = {2};
      bins breakpoint = {3};
      bins load_misaligned = {4};
      bins load_access = {5};
      bins store_misaligned = {6};
      bins store_access = {7};
      bins ecall = {8, 11};
    }
    cp_target: coverpoint target {
      bins own_scratchpad = {TgtOwnSpm};
      bins other_scratchpad = {TgtOtherSpm};
      bins peripherals = {TgtPeriph};
      bins fabric = {TgtFabric};
      bins hole = {TgtHole};
    }
    x_cause_target: cross cp_cause, cp_target;
  endgroup

  covergroup cg_debug_cmd with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins access_register = {CmdReg};
      bins access_memory = {CmdMem};
      bins access_memory_bad_size = {CmdMemSize};
      bins quick_access = {CmdQuick};
      bins other_type = {CmdOther};
    }
  endgroup

  covergroup cg_debug_cmderr with function sample (int unsigned cmderr);
    cp_cmderr: coverpoint cmderr {
      bins none = {0};
      bins busy = {1};
      bins not_supported = {2};
      bins exception = {3};
      bins halt_resume = {4};
      bins bus = {5};
    }
  endgroup

  covergroup cg_debug_reg with function sample (int unsigned kind, bit write, int unsigned cmderr);
    cp_kind: coverpoint kind {
      bins gpr = {RegGpr};
      bins csr = {RegCsr};
      bins above_gprs = {RegAbove};
      bins no_transfer = {RegNoTransfer};
      bins bad_size = {RegBadSize};
      bins postexec = {RegPostexec};
    }
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    cp_result: coverpoint cmderr {
      bins none = {0}; bins not_supported = {2}; bins exception = {3}; bins halt_resume = {4};
    }
    x_kind_dir: cross cp_kind, cp_dir;
  endgroup

  covergroup cg_debug_mem with function sample (
    int unsigned size, bit write, int unsigned region, bit postinc, int unsigned cmderr
  );
    cp_size: coverpoint size {bins byte_size = {0}; bins half_size = {1}; bins word_size = {2};}
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    cp_region: coverpoint region {
      bins scratchpad = {dl_pkg::RegionSpm};
      bins peripherals = {dl_pkg::RegionPeriph};
      bins fabric = {dl_pkg::RegionFabric};
      bins hole = {dl_pkg::RegionHole};
    }
    cp_postinc: coverpoint postinc {bins off = {0}; bins on = {1};}
    cp_result: coverpoint cmderr {bins none = {0}; bins bus = {5};}
    x_size_dir: cross cp_size, cp_dir;
    x_region_dir: cross cp_region, cp_dir;
    x_region_result: cross cp_region, cp_result;
  endgroup

  covergroup cg_debug_run with function sample (int unsigned op, int unsigned hart_kind);
    cp_op: coverpoint op {
      bins halt = {OpHalt};
      bins resume = {OpResume};
      bins step = {OpStep};
      bins halt_and_resume = {OpHaltBoth};
    }
    cp_hart: coverpoint hart_kind {
      bins independent = {HartIndep}; bins pair = {HartPair}; bins triple = {HartTriple};
    }
    x_op_hart: cross cp_op, cp_hart;
  endgroup

  covergroup cg_debug_absent with function sample (bit nonexistent, bit resume);
    cp_target: coverpoint nonexistent {bins helper = {0}; bins nonexistent = {1};}
    cp_req: coverpoint resume {bins halt = {0}; bins resume = {1};}
    x_target_req: cross cp_target, cp_req;
  endgroup

  covergroup cg_debug_cause with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins ebreak = {1}; bins trigger = {2}; bins haltreq = {3}; bins step = {4};
    }
  endgroup

  covergroup cg_debug_trigger with function sample (int unsigned sel, int unsigned match);
    cp_select: coverpoint sel {bins trigger0 = {0}; bins trigger1 = {1};}
    cp_match: coverpoint match {
      bins execute = {MatchExecute}; bins load = {MatchLoad}; bins store = {MatchStore};
      bins off = {MatchOff};
    }
    x_select_match: cross cp_select, cp_match;
  endgroup

  covergroup cg_rec_trigger with function sample (int unsigned trigger, int unsigned phase);
    cp_trigger: coverpoint trigger {
      bins dual_mismatch = {TrigDual};
      bins triple_outvote = {TrigOutvote};
      bins triple_nomajority = {TrigNoMajority};
      bins replay_fault = {TrigReplay};
      bins resync = {TrigResync};
    }
    cp_phase: coverpoint phase {
      bins first = {PhaseFirst}; bins restart_restore = {PhaseRestore};
      bins restart_replay = {PhaseReplay};
    }
    x_trigger_phase: cross cp_trigger, cp_phase;
  endgroup

  covergroup cg_rec_words with function sample (bit uncorrectable, int unsigned mode);
    cp_word: coverpoint uncorrectable {bins corrected = {0}; bins uncorrectable = {1};}
    cp_mode: coverpoint mode {bins pair = {1}; bins triple = {2};}
    x_word_mode: cross cp_word, cp_mode;
  endgroup

  covergroup cg_rec_state with function sample (int unsigned state, int unsigned from);
    cp_entered: coverpoint state {
      bins idle = {0};
      bins drain = {1};
      bins clear = {2};
      bins restore = {3};
      bins sw_wait = {4};
      bins sw_reload = {5};
      bins held = {6};
    }
  endgroup

  covergroup cg_rec_held with function sample (int unsigned from);
    cp_from: coverpoint from {
      bins drain = {RecDrain};
      bins restore = {RecRestore};
      bins replay = {RecIdle};
      bins sw_wait = {RecSwWait};
      bins sw_reload = {RecSwReload};
    }
  endgroup

  covergroup cg_rec_drain with function sample (int unsigned kind, int unsigned mode);
    cp_kind: coverpoint kind {
      bins nothing_outstanding = {DrainNothing};
      bins outstanding_access = {DrainOutstanding};
      bins parked_read_withdrawn = {DrainWithdraw};
    }
    cp_mode: coverpoint mode {bins pair = {1}; bins triple = {2};}
    x_kind_mode: cross cp_kind, cp_mode;
  endgroup

  covergroup cg_rec_triple with function sample (bit quiesce, bit member_held);
    cp_quiesce: coverpoint quiesce {bins majority_quiesced = {1};}
    cp_member: coverpoint member_held {bins outvoted_member_held = {1};}
  endgroup

  covergroup cg_rec_lock with function sample (int unsigned outcome, int unsigned members);
    cp_outcome: coverpoint outcome {
      bins restored = {LockRestored}; bins aborted = {LockAborted}; bins split = {LockSplit};
    }
    cp_kind: coverpoint members {bins pair = {1}; bins triple = {2};}
    x_outcome_kind: cross cp_outcome, cp_kind;
  endgroup

  function new(top_cfg cfg);
    this.cfg       = cfg;
    cg_host        = new();
    cg_core_access = new();
    cg_fault       = new();
    cg_debug_cmd   = new();
    cg_debug_cmderr = new();
    cg_debug_reg   = new();
    cg_debug_mem   = new();
    cg_debug_run   = new();
    cg_debug_absent = new();
    cg_debug_cause = new();
    cg_debug_trigger = new();
    cg_rec_trigger = new();
    cg_rec_words   = new();
    cg_rec_state   = new();
    cg_rec_held    = new();
    cg_rec_drain   = new();
    cg_rec_triple  = new();
    cg_rec_lock    = new();
    inst           = this;
    dm_active      = 1'b0;
    dm_hartsel     = 0;
    dm_data0       = '0;
    dm_data1       = '0;
    dm_cmderr      = '0;
    cmd_pending    = 1'b0;
    dcsr_read_done = 1'b0;
    foreach (step_armed[h]) begin
      step_armed[h]    = 1'b0;
      tselect[h]       = '0;
      drain_sampled[h] = 1'b0;
      drain_withdraw[h] = 1'b0;
      lock_helpers[h]  = '0;
      lock_forming[h]  = 1'b0;
      lock_restored[h] = 1'b0;
    end
    foreach (reg_known[c, r]) reg_known[c][r] = (r == 0);
    foreach (regs[c, r]) regs[c][r] = '0;
  endfunction

  function int unsigned host_target(logic [63:0] addr);
    logic [63:0] offset;
    offset = addr & ((64'(1) << dl_pkg::SlvWindowBits) - 1);
    if ((addr >> dl_pkg::SlvWindowBits) != 0) return HostHole;
    if (offset < 64'(dl_pkg::SlvSpmOffset) + 64'(cfg.spm_bytes)) return HostSpm;
    if ((offset >= 64'(dl_pkg::SlvPeriphOffset)) &&
        (offset <= 64'(dl_pkg::PeriphEnd - dl_pkg::SpmBase))) begin
      return HostRegs;
    end
    return HostHole;
  endfunction

  virtual function void completed(dl_axi_master_pkg::dl_axi_master_txn t);
    logic [1:0] resp;
    if (t.is_write) begin
      resp = t.bresp;
    end else begin
      resp = 2'b00;
      foreach (t.rresp[i]) begin
        if (t.rresp[i] > resp) resp = t.rresp[i];
      end
    end
    cg_host.sample(t.is_write, t.burst, t.len, t.size, host_target(t.addr), resp);
  endfunction

  function int unsigned core_target(int unsigned core, logic [31:0] addr);
    logic [31:0] own;
    own = cfg.spm_own(core);
    if ((addr >= own) && (addr < own + 32'(cfg.region_bytes))) return TgtOwnSpm;
    if ((addr >= dl_pkg::SpmBase) && (addr < dl_pkg::SpmBase + 32'(cfg.spm_bytes))) begin
      return TgtOtherSpm;
    end
    if ((addr >= dl_pkg::PeriphBase) && (addr <= dl_pkg::PeriphEnd)) return TgtPeriph;
    if (addr >= dl_pkg::FabricBase) return TgtFabric;
    return TgtHole;
  endfunction

  // The access kind of an instruction (32-bit or compressed), AccNone for every other one.
  static function int unsigned access_kind(logic [31:0] insn);
    if (insn[1:0] != 2'b11) begin
      // c.lw, c.sw (quadrant 0), c.lwsp, c.swsp (quadrant 2)
      if ((insn[1:0] == 2'b00) && (insn[15:13] == 3'b010)) return AccLoad;
      if ((insn[1:0] == 2'b00) && (insn[15:13] == 3'b110)) return AccStore;
      if ((insn[1:0] == 2'b10) && (insn[15:13] == 3'b010)) return AccLoad;
      if ((insn[1:0] == 2'b10) && (insn[15:13] == 3'b110)) return AccStore;
      return AccNone;
    end
    case (insn[6:0])
      7'h03:   return AccLoad;
      7'h23:   return AccStore;
      7'h2f:   return (insn[31:28] == 4'b0001) ? AccLrSc : AccAmo;
      default: return AccNone;
    endcase
  endfunction

  // Base register and offset of an access instruction (RV32I/A formats; c.lw, c.sw, c.lwsp,
  // c.swsp).
  static function void access_operands(logic [31:0] insn, output int unsigned base,
                                       output logic [31:0] offset);
    if (insn[1:0] == 2'b00) begin
      base   = 8 + insn[9:7];
      offset = {25'h0, insn[5], insn[12:10], insn[6], 2'b00};
    end else if (insn[1:0] == 2'b10) begin
      base = 2;
      offset = (insn[15:13] == 3'b010) ? {24'h0, insn[3:2], insn[12], insn[6:4], 2'b00} :
                                         {24'h0, insn[8:7], insn[12:9], 2'b00};
    end else begin
      base = insn[19:15];
      case (insn[6:0])
        7'h03:   offset = {{20{insn[31]}}, insn[31:20]};
        7'h23:   offset = {{20{insn[31]}}, insn[31:25], insn[11:7]};
        default: offset = '0;
      endcase
    end
  endfunction

  // A trap with a load or store cause belongs to the access; any other trap (an instruction
  // fault among them, whose instruction bits may be the erroneous fetch data) to the PC.
  function void sample_commit(int unsigned core, dl_pkg::dl_trace_t t);
    logic        [31:0] insn;
    int unsigned        kind;
    bit                 data_fault;
    int unsigned        base;
    logic        [31:0] offset;
    logic        [31:0] addr;
    bit                 addr_known;
    insn       = t.compressed ? {16'h0, t.insn[15:0]} : t.insn;
    kind       = access_kind(insn);
    data_fault = t.trap && (t.cause >= 4) && (t.cause <= 7);
    addr_known = 1'b0;
    addr       = '0;
    if ((kind != AccNone) && (!t.trap || data_fault)) begin
      access_operands(insn, base, offset);
      addr_known = reg_known[core][base];
      addr       = regs[core][base] + offset;
      if (addr_known) cg_core_access.sample(core, kind, core_target(core, addr), t.trap);
    end
    if (t.trap && (!data_fault || addr_known)) begin
      cg_fault.sample(t.cause, core_target(core, data_fault ? addr : t.pc));
    end
    if (t.rd_we && !t.trap && (t.rd != 0)) begin
      regs[core][t.rd]      = t.rd_wdata;
      reg_known[core][t.rd] = 1'b1;
    end
  endfunction

  // Samples the commit trace of one core at every falling edge of its clock, as its monitor does.
  task watch(int unsigned core);
    virtual top_trace_if vif;
    vif = top_vifs::trace[core];
    forever begin
      @(negedge vif.clk_i);
      if (vif.rst_ni !== 1'b1) begin
        for (int r = 1; r < 32; r++) reg_known[core][r] = 1'b0;
        continue;
      end
      for (int s = 0; s < 2; s++) begin
        if (vif.trace[s].valid === 1'b1) sample_commit(core, vif.trace[s]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Debug module
  // ---------------------------------------------------------------------------------------------

  // A helper of a formed group: its hart-ID input is the main core's (the redundancy unit fans
  // the main slot's inputs, the hart ID among them, out to every member).
  function bit is_helper(int unsigned h);
    return (inj != null) && (inj.core_in[h].hart_id !== 32'(h));
  endfunction

  // Hart h as the debug module sees it: independent, or the main core of a pair or a triple (the
  // number of other cores whose hart-ID input is h).
  function int unsigned hart_kind(int unsigned h);
    int unsigned n;
    n = 0;
    if (inj == null) return HartIndep;
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      if ((c != h) && (inj.core_in[c].hart_id === 32'(h))) n++;
    end
    return (n >= 2) ? HartTriple : (n == 1) ? HartPair : HartIndep;
  endfunction

  // The region of a debug memory address (architecture, Address map).
  function int unsigned mem_region(logic [31:0] addr);
    if ((addr >= dl_pkg::SpmBase) && (addr < dl_pkg::SpmBase + 32'(cfg.spm_bytes))) begin
      return dl_pkg::RegionSpm;
    end
    if ((addr >= dl_pkg::PeriphBase) && (addr <= dl_pkg::PeriphEnd)) return dl_pkg::RegionPeriph;
    if (addr >= dl_pkg::FabricBase) return dl_pkg::RegionFabric;
    return dl_pkg::RegionHole;
  endfunction

  // The match of a tdata1 value (mcontrol: execute [2], store [1], load [0]; anything else off).
  static function int unsigned trigger_match(logic [31:0] tdata1);
    if (tdata1[31:28] != 4'd2) return MatchOff;
    if (tdata1[2]) return MatchExecute;
    if (tdata1[1]) return MatchStore;
    if (tdata1[0]) return MatchLoad;
    return MatchOff;
  endfunction

  // A dmcontrol write with haltreq or resumereq for the selected hart.
  function void run_request(bit haltreq, bit resumereq);
    int unsigned h;
    int unsigned op;
    h = dm_hartsel;
    if (h >= cfg.num_cores) begin
      cg_debug_absent.sample(1'b1, !haltreq);
      return;
    end
    if (is_helper(h)) begin
      cg_debug_absent.sample(1'b0, !haltreq);
      return;
    end
    op = (haltreq && resumereq) ? OpHaltBoth : haltreq ? OpHalt : step_armed[h] ? OpStep : OpResume;
    cg_debug_run.sample(op, hart_kind(h));
  endfunction

  // A write to command that starts a command (cmderr 0, no command running).
  function void command_start(logic [31:0] word);
    int unsigned kind;
    cmd_word    = word;
    cmd_hart    = dm_hartsel;
    cmd_data0   = dm_data0;
    cmd_data1   = dm_data1;
    cmd_pending = 1'b1;
    case (word[31:24])
      8'd0:    kind = CmdReg;
      8'd1:    kind = CmdQuick;
      8'd2:    kind = (word[22:20] <= 3'd2) ? CmdMem : CmdMemSize;
      default: kind = CmdOther;
    endcase
    cg_debug_cmd.sample(kind);
  endfunction

  // The end of the running command with its cmderr.
  function void command_end(logic [2:0] cmderr);
    logic [15:0] regno;
    bit          write;
    int unsigned kind;
    cmd_pending = 1'b0;
    regno       = cmd_word[15:0];
    write       = cmd_word[16];
    if (cmd_word[31:24] == 8'd0) begin
      kind = (cmd_word[22:20] != 3'd2) ? RegBadSize : cmd_word[18] ? RegPostexec :
             !cmd_word[17] ? RegNoTransfer : (regno < 16'h1000) ? RegCsr :
             (regno <= 16'h101f) ? RegGpr : RegAbove;
      cg_debug_reg.sample(kind, write, cmderr);
      if ((cmderr == 0) && ((kind == RegCsr) || (kind == RegGpr)) && (cmd_hart < cfg.num_cores))
      begin
        if (write && (regno == RegnoDcsr)) step_armed[cmd_hart] = cmd_data0[2];
        if (write && (regno == RegnoTselect)) tselect[cmd_hart] = cmd_data0;
        if (write && (regno == RegnoTdata1)) begin
          cg_debug_trigger.sample(tselect[cmd_hart], trigger_match(cmd_data0));
        end
        dcsr_read_done = !write && (regno == RegnoDcsr);
      end
    end else if ((cmd_word[31:24] == 8'd2) && (cmd_word[22:20] <= 3'd2)) begin
      cg_debug_mem.sample(cmd_word[22:20], write, mem_region(cmd_data1), cmd_word[19], cmderr);
      if ((cmderr == 0) && cmd_word[19]) dm_data1 = cmd_data1 + (32'd1 << cmd_word[22:20]);
    end
  endfunction

  // One completed APB access inside the debug window (debug module document, Registers).
  function void apb_access(logic [6:0] regno, bit write, logic [31:0] wdata, logic [31:0] rdata);
    if (write) begin
      if (regno == DmControl) begin
        if (dm_active && wdata[0] && (wdata[31] || wdata[30])) begin
          dm_hartsel = wdata[25:16];
          run_request(wdata[31], wdata[30]);
        end
        if (wdata[0]) dm_hartsel = wdata[25:16];
        if (!wdata[0]) begin
          dm_cmderr      = '0;
          dcsr_read_done = 1'b0;
        end
        dm_active = wdata[0];
      end else if (dm_active && !cmd_pending) begin
        case (regno)
          DmData0:      dm_data0 = wdata;
          DmData1:      dm_data1 = wdata;
          DmAbstractcs: dm_cmderr = dm_cmderr & ~wdata[10:8];
          DmCommand:    if (dm_cmderr == 0) command_start(wdata);
          default:      ;
        endcase
      end
    end else if (dm_active) begin
      if (regno == DmAbstractcs) begin
        dm_cmderr = rdata[10:8];
        if (!rdata[12]) begin
          cg_debug_cmderr.sample(rdata[10:8]);
          if (cmd_pending) command_end(rdata[10:8]);
        end
      end else if ((regno == DmData0) && !cmd_pending) begin
        dm_data0 = rdata;
        if (dcsr_read_done) cg_debug_cause.sample(rdata[8:6]);
        dcsr_read_done = 1'b0;
      end
    end
  endfunction

  // Every completed APB access, from the registered copies at the falling edge (dl_apb_if).
  task watch_apb();
    virtual dl_apb_if vif;
    vif = top_vifs::apb;
    if (vif == null) return;
    forever begin
      @(negedge vif.clk_i);
      if (vif.s_rst_n !== 1'b1) begin
        dm_active      = 1'b0;
        dm_cmderr      = '0;
        cmd_pending    = 1'b0;
        dcsr_read_done = 1'b0;
        foreach (step_armed[h]) step_armed[h] = 1'b0;
        continue;
      end
      if ((vif.s_psel === 1'b1) && (vif.s_penable === 1'b1) && (vif.s_pready === 1'b1) &&
          (vif.s_pslverr !== 1'b1) && (vif.s_paddr[31:9] == '0)) begin
        apb_access(vif.s_paddr[8:2], vif.s_pwrite, vif.s_pwdata, vif.s_prdata);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Rapid recovery
  // ---------------------------------------------------------------------------------------------

  // One step of the recovery controller model of group slot g (top_recovery_model.step): its
  // inputs (mode, the flags word of dl_recovery_model_step, the outstanding count), the state of
  // the cycle and the state after it, the packed outputs and the fault codes logged.
  static function void sample_recovery(int unsigned g, int unsigned mode, int flags,
                                       int outstanding, int unsigned state, int unsigned next,
                                       int outputs, int unsigned events[$]);
    if (inst != null) inst.recovery_step(g, mode, flags, outstanding, state, next, outputs, events);
  endfunction

  function void recovery_step(int unsigned g, int unsigned mode, int flags, int outstanding,
                              int unsigned state, int unsigned next, int outputs,
                              int unsigned events[$]);
    bit          replay_fault;
    bit          replaying;
    bit          resync;
    bit          lock;
    int unsigned trigger;
    int unsigned phase;
    bit          parked;
    replay_fault = flags[2];
    replaying    = flags[3];
    resync       = flags[4];
    lock         = flags[5];
    if (((state == RecIdle) || (state == RecRestore)) && (next == RecDrain) && !lock &&
        (mode != 0)) begin
      phase   = (state == RecRestore) ? PhaseRestore : replaying ? PhaseReplay : PhaseFirst;
      trigger = replay_fault ? TrigReplay : resync ? TrigResync : (mode == 1) ? TrigDual :
                flags[1] ? TrigNoMajority : TrigOutvote;
      cg_rec_trigger.sample(trigger, phase);
    end
    foreach (events[i]) begin
      if (events[i] == int'(dl_pkg::FaultBackupCorr)) cg_rec_words.sample(1'b0, mode);
      if (events[i] == int'(dl_pkg::FaultBackupUncorr)) cg_rec_words.sample(1'b1, mode);
    end
    if (next != state) begin
      cg_rec_state.sample(next, state);
      if (next == RecHeld) cg_rec_held.sample(state);
    end
    if ((next == RecDrain) && (state != RecDrain)) begin
      drain_sampled[g]  = 1'b0;
      drain_withdraw[g] = 1'b0;
    end
    if (state == RecDrain) begin
      if (outstanding > 0) drain_sampled[g] = 1'b1;
      parked = (top_vifs::unit_if != null) &&
               (((top_vifs::unit_if.wq_park[g] === 1'b1) &&
                 (top_vifs::unit_if.wq_withdraw[g] === 1'b1)) ||
                ((top_vifs::unit_if.event_park[g] === 1'b1) &&
                 (top_vifs::unit_if.event_withdraw[g] === 1'b1)));
      if (parked) drain_withdraw[g] = 1'b1;
      if (next != RecDrain) begin
        cg_rec_drain.sample(drain_withdraw[g] ? DrainWithdraw : drain_sampled[g] ?
                            DrainOutstanding : DrainNothing, mode);
      end
    end
    if (outputs[14] || ((outputs >> 15) & 7) != 0) begin
      cg_rec_triple.sample(outputs[14], ((outputs >> 15) & 7) != 0);
    end
  endfunction

  // The split-lock lock sequence of each group slot, at the redundancy unit's boundary: the fan-out
  // to a group of started cores begins at the lock (redundancy unit document, Split-lock), the
  // recovery unit's lock sequence then restores every member, an abort ends the fan-out without a
  // restore, and the exit ends it after one.
  task watch_lock();
    forever begin
      @(negedge inj.clk_core_i);
      if (top_vifs::ctrl.rst_n !== 1'b1) begin
        foreach (lock_helpers[g]) begin
          lock_helpers[g]  = '0;
          lock_forming[g]  = 1'b0;
          lock_restored[g] = 1'b0;
        end
        continue;
      end
      for (int unsigned g = 0; g < cfg.num_cores / 2; g++) begin
        logic [7:0]  h;
        int unsigned kind;
        h = '0;
        for (int unsigned c = 0; c < cfg.num_cores; c++) begin
          if ((c != g) && (inj.core_in[c].hart_id === 32'(g))) h[c] = 1'b1;
        end
        kind = ($countones(h) >= 2) ? 2 : 1;
        if ((lock_helpers[g] == '0) && (h != '0)) begin
          lock_forming[g]  = inj.core_in[g].fetch_enable === 1'b1;
          lock_restored[g] = 1'b0;
        end
        if (lock_forming[g] && (h != '0) && !lock_restored[g] &&
            (inj.restore_valid[g] === 1'b1)) begin
          lock_restored[g] = 1'b1;
          cg_rec_lock.sample(LockRestored, kind);
        end
        if ((lock_helpers[g] != '0) && (h == '0)) begin
          if (lock_forming[g]) begin
            cg_rec_lock.sample(lock_restored[g] ? LockSplit : LockAborted,
                               ($countones(lock_helpers[g]) >= 2) ? 2 : 1);
          end
          lock_forming[g] = 1'b0;
        end
        lock_helpers[g] = h;
      end
    end
  endtask

  task run();
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      automatic int unsigned k = c;
      fork
        watch(k);
      join_none
    end
    fork
      begin
        while (top_group_base::inj == null) @(posedge top_vifs::ctrl.clk_core_i);
        inj = top_group_base::inj;
        fork
          watch_apb();
          watch_lock();
        join_none
      end
    join_none
  endtask
endclass
