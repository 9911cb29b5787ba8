// dl_hmr_pkg: definitions of the redundancy unit.
// The bundles of a core's outputs (core_out_t: every dl_core output except the commit trace) and
// of its slot-side inputs (core_in_t), the group modes, the fault-log entry, the register offsets
// of page PageHmr and the group membership functions. No logic, no latency.
package dl_hmr_pkg;

  // Every output of dl_core except the commit trace, in dl_core's port order.
  typedef struct packed {
    logic                    fetch_req_valid;
    dl_pkg::dl_fetch_req_t   fetch_req;
    logic                    fetch_kill;
    logic                    icache_flush;
    logic                    data_req_valid;
    dl_pkg::dl_data_req_t    data_req;
    logic                    data_cancel;
    logic                    debug_halted;
    logic                    dbg_reg_req_ready;
    logic                    dbg_reg_rsp_valid;
    dl_pkg::dl_dbg_reg_rsp_t dbg_reg_rsp;
    dl_pkg::dl_backup_t      backup;
    logic                    sleep;
    logic                    wake;
  } core_out_t;

  // Every input of dl_core that comes from the core slot, plus the enable of the core's clock gate.
  typedef struct packed {
    logic                    fetch_req_ready;
    logic                    fetch_rsp_valid;
    dl_pkg::dl_fetch_rsp_t   fetch_rsp;
    logic                    data_gnt;
    logic                    data_rsp_valid;
    dl_pkg::dl_data_rsp_t    data_rsp;
    dl_pkg::dl_irq_t         irq;
    logic                    debug_halt_req;
    logic                    debug_resume_req;
    logic                    dbg_reg_req_valid;
    dl_pkg::dl_dbg_reg_req_t dbg_reg_req;
    logic                    clock_en;
    logic [31:0]             hart_id;
    logic [31:0]             boot_addr;
    logic                    fetch_enable;
  } core_in_t;

  // Mode of a group slot.
  typedef enum logic [1:0] {
    HmrIndependent = 2'd0,
    HmrDual        = 2'd1,
    HmrTriple      = 2'd2
  } hmr_mode_e;

  // Width of a core index and of a group-slot index in registers and log entries.
  localparam int unsigned CoreIdxBits = $clog2(dl_pkg::MaxCores);
  localparam int unsigned GroupIdxBits = $clog2(dl_pkg::MaxCores / 2);
  localparam int unsigned MaxGroupSlots = dl_pkg::MaxCores / 2;
  localparam int unsigned TripleMembers = 3;
  localparam int unsigned MaxFaultLogDepth = 16;

  // Bits of the registered one-hot selects: a core's fan-out source (own slot, pair main, triple
  // main) and a slot's output (own core, pair, triple, idle for a helper).
  localparam int unsigned SelOwn = 0;
  localparam int unsigned SelPair = 1;
  localparam int unsigned SelTriple = 2;
  localparam int unsigned SelIdle = 3;

  // A fault event as a unit detects it, and the log entry that adds its cycle stamp.
  typedef struct packed {
    dl_pkg::dl_fault_e       code;
    logic [CoreIdxBits-1:0]  core;     // outvoted core (triple) or main core (pair, mode reject)
    logic [GroupIdxBits-1:0] group;    // group slot: the main core's index
    logic                    multi;    // more than one core of a triple flagged in that cycle
    logic [2:0]              members;  // triple events: bit m = member m flagged in that cycle
  } fault_event_t;

  typedef struct packed {
    fault_event_t event_info;
    logic [31:0] stamp;  // cycle counter value in the cycle of the event
  } fault_entry_t;

  // Register offsets (byte addresses inside the page).
  localparam logic [11:0] OffId = 12'h000;
  localparam logic [11:0] OffConfig = 12'h004;
  localparam logic [11:0] OffGroupStatus = 12'h008;
  localparam logic [11:0] OffPairMode0 = 12'h010;
  localparam logic [11:0] OffTripleMode0 = 12'h020;
  localparam logic [11:0] OffFaultStatus = 12'h040;
  localparam logic [11:0] OffFaultHead = 12'h044;
  localparam logic [11:0] OffFaultStamp = 12'h048;
  localparam logic [11:0] OffFaultPop = 12'h04C;
  localparam logic [11:0] OffFaultOut = 12'h050;
  localparam logic [11:0] OffFaultCode = 12'h054;
  localparam logic [11:0] OffIrqEnable = 12'h058;
  localparam logic [11:0] OffSplitStatus = 12'h060;
  localparam logic [11:0] OffSp0 = 12'h080;  // SP[i] at OffSp0 + 4i

  localparam logic [31:0] HmrIdValue = 32'h444C_484D;  // "DLHM"

  // Bit positions of the register fields.
  localparam int unsigned ModeEnBit = 0;
  localparam int unsigned ModeActiveBit = 1;
  localparam int unsigned ModeSlStateLsb = 4;  // two bits, sl_state_e
  localparam int unsigned ModeRejectedBit = 8;
  localparam int unsigned ModeAbortedBit = 9;
  localparam int unsigned ModeStatusLsb = 16;  // HELD (pair) or OUTVOTED (triple)
  localparam int unsigned ModeTripleHeldBit = 24;  // HELD (triple)
  localparam int unsigned FaultNotEmptyBit = 0;
  localparam int unsigned FaultOverflowBit = 1;
  localparam int unsigned FaultCountLsb = 8;
  localparam int unsigned HeadCodeLsb = 0;
  localparam int unsigned HeadCoreLsb = 8;
  localparam int unsigned HeadGroupLsb = 16;
  localparam int unsigned HeadMultiBit = 24;
  localparam int unsigned HeadMembersLsb = 25;
  localparam int unsigned HeadValidBit = 31;
  localparam int unsigned IrqEnFaultBit = 0;
  localparam int unsigned IrqEnLogBit = 1;
  localparam int unsigned SplitSavedLsb = 0;
  localparam int unsigned SplitHelperIrqLsb = 8;
  localparam int unsigned SplitReturningLsb = 16;

  // Split-lock state of a group slot (SL_STATE of the mode registers).
  typedef enum logic [1:0] {
    SlIdle  = 2'd0,  // no transition
    SlEntry = 2'd1,  // entry requested: helper interrupts, waiting for every member to meet
    SlSync  = 2'd2,  // locked: the recovery unit copies the main core's state into every member
    SlExit  = 2'd3   // exit accepted during a sequence, applied after its release
  } sl_state_e;

  // Output gating of a group (pair checker or triple voter): the valids of a blocked cycle are
  // dropped; the data request uses the early block (the request check), everything else the
  // late one (the full check), which also turns a request that leaves into a cancel.
  function automatic core_out_t hmr_gate_outputs(core_out_t out, logic block_all, logic block_req);
    core_out_t gated;
    gated                   = out;
    gated.fetch_req_valid   = out.fetch_req_valid && !block_all;
    gated.fetch_kill        = out.fetch_kill && !block_all;
    gated.icache_flush      = out.icache_flush && !block_all;
    gated.dbg_reg_req_ready = out.dbg_reg_req_ready && !block_all;
    gated.dbg_reg_rsp_valid = out.dbg_reg_rsp_valid && !block_all;
    gated.data_req_valid    = out.data_req_valid && !block_req;
    gated.data_cancel       = gated.data_req_valid && (out.data_cancel || block_all);
    return gated;
  endfunction

  // Group membership. Pair k is (k, k + N/2); triple k is (k, k + N/3, k + 2N/3). Core c is in
  // pair c mod N/2 when c < 2 (N/2), and in triple c mod N/3. Elaboration-time only.
  function automatic bit hmr_in_pair(dl_pkg::dl_cfg_t cfg, int unsigned core);
    return core < 2 * dl_pkg::dl_num_pairs(cfg);
  endfunction

  function automatic int unsigned hmr_pair_of(dl_pkg::dl_cfg_t cfg, int unsigned core);
    return core % dl_pkg::dl_num_pairs(cfg);
  endfunction

  function automatic int unsigned hmr_triple_of(dl_pkg::dl_cfg_t cfg, int unsigned core);
    return core % dl_pkg::dl_num_triples(cfg);
  endfunction

endpackage
