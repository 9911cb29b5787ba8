// dl_pkg: shared definitions of the Dunlin-CC cluster.
// Holds the configuration struct dl_cfg_t with its two shipped presets, the functions that derive
// sizes from it, the configuration check, the address map, the QoS classes and the fixed-width
// request/response structs that pass between units. Structs whose widths follow the configuration
// (AXI, APB, fabric source ports) are declared with the macros of dl_typedef.svh.
// No logic, no latency.
package dl_pkg;

  // Not every unit uses every shared constant, and the derived-value functions take the whole
  // configuration to read a few of its fields.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    int unsigned NumCores;        // cores and core slots
    int unsigned NumBanks;        // scratchpad banks
    int unsigned BankWords;       // 32-bit words per bank
    int unsigned L0Bytes;         // private L0 per slot
    int unsigned L1Bytes;         // shared L1
    int unsigned L1Ways;
    int unsigned L1Mshrs;
    int unsigned LineBytes;       // cache line, both levels
    int unsigned DmaChannels;
    int unsigned DmaBursts;       // bursts in flight per channel
    int unsigned DmaWordPorts;    // DMA ports into the scratchpad, one word each
    int unsigned MstDataBits;     // AXI master data width
    int unsigned SlvDataBits;     // AXI slave data width
    int unsigned AxiAddrBits;
    int unsigned SlvIdBits;
    int unsigned MstIdBits;
    int unsigned MaxBurstBeats;   // AXI master burst limit
    int unsigned NumQueues;       // work queues
    int unsigned QueueDepth;      // descriptors per queue
    int unsigned NumClasses;      // QoS classes, class 0 is urgent
    int unsigned PmpRegions;
    int unsigned BhtEntries;      // gshare 2-bit counters
    int unsigned BtbEntries;
    int unsigned RasDepth;
    int unsigned NumBarriers;
    int unsigned NumBackupSets;   // one per main core of a pair
    int unsigned NumIrqLines;     // external interrupt lines
    int unsigned NumIrqPrio;      // interrupt priority levels, 0 never interrupts
    int unsigned NumHpmCounters;  // mhpmcounter3 upward
    int unsigned NumTriggers;     // debug triggers per core
    int unsigned ReplayEntries;   // replay log entries per group
  } dl_cfg_t;

  // flow-offload, the main configuration
  localparam dl_cfg_t DlCfgFlowOffload = '{
    NumCores: 6,
    NumBanks: 16,
    BankWords: 2048,
    L0Bytes: 1024,
    L1Bytes: 16384,
    L1Ways: 4,
    L1Mshrs: 4,
    LineBytes: 32,
    DmaChannels: 4,
    DmaBursts: 8,
    DmaWordPorts: 4,
    MstDataBits: 128,
    SlvDataBits: 64,
    AxiAddrBits: 40,
    SlvIdBits: 4,
    MstIdBits: 6,
    MaxBurstBeats: 16,
    NumQueues: 8,
    QueueDepth: 32,
    NumClasses: 4,
    PmpRegions: 16,
    BhtEntries: 512,
    BtbEntries: 32,
    RasDepth: 4,
    NumBarriers: 8,
    NumBackupSets: 3,
    NumIrqLines: 64,
    NumIrqPrio: 8,
    NumHpmCounters: 8,
    NumTriggers: 2,
    ReplayEntries: 4
  };

  // board-mgmt, the smallest configuration
  localparam dl_cfg_t DlCfgBoardMgmt = '{
    NumCores: 3,
    NumBanks: 4,
    BankWords: 256,
    L0Bytes: 256,
    L1Bytes: 2048,
    L1Ways: 2,
    L1Mshrs: 2,
    LineBytes: 32,
    DmaChannels: 1,
    DmaBursts: 2,
    DmaWordPorts: 2,
    MstDataBits: 64,
    SlvDataBits: 64,
    AxiAddrBits: 40,
    SlvIdBits: 4,
    MstIdBits: 6,
    MaxBurstBeats: 16,
    NumQueues: 2,
    QueueDepth: 4,
    NumClasses: 2,
    PmpRegions: 4,
    BhtEntries: 128,
    BtbEntries: 8,
    RasDepth: 4,
    NumBarriers: 2,
    NumBackupSets: 1,
    NumIrqLines: 64,
    NumIrqPrio: 8,
    NumHpmCounters: 8,
    NumTriggers: 2,
    ReplayEntries: 4
  };

  // Preset selector for test benches and lint tops, which cannot take a struct on a command line.
  typedef enum int unsigned {
    DlPresetFlowOffload = 0,
    DlPresetBoardMgmt   = 1
  } dl_preset_e;

  function automatic dl_cfg_t dl_cfg_preset(int unsigned preset);
    return (preset == DlPresetBoardMgmt) ? DlCfgBoardMgmt : DlCfgFlowOffload;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fixed architectural sizes (not configurable)
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned XLEN = 32;
  localparam int unsigned FetchBits = 64;  // core fetch port, one block per cycle
  localparam int unsigned MaxCores = 8;  // width of core masks in registers
  localparam int unsigned MaxPmpRegions = 16;  // width of the CSR snapshot
  localparam int unsigned MaxHpmCounters = 8;
  localparam int unsigned MaxClasses = 4;
  localparam int unsigned ClassBits = 2;  // width of a QoS class field
  localparam int unsigned UrgentClass = 0;
  localparam int unsigned RegSrcBits = 4;  // register-bus requester index
  localparam int unsigned FabSrcIdBits = 4;  // AXI ID of one fabric source, before remap
  localparam int unsigned SpmPortIdBits = 5;  // scratchpad requester index
  localparam int unsigned PageBits = 12;  // one register target per 4 KiB page

  // ---------------------------------------------------------------------------------------------
  // Address map, core view
  // ---------------------------------------------------------------------------------------------

  localparam logic [31:0] SpmBase = 32'h1000_0000;
  localparam logic [31:0] PeriphBase = 32'h1020_0000;
  localparam logic [31:0] PeriphEnd = 32'h102F_FFFF;
  localparam logic [31:0] FabricBase = 32'h8000_0000;
  localparam logic [31:0] BootAddrDefault = 32'h8000_0000;
  // The slave port sees a 16 MiB window laid out as the core view minus SpmBase.
  localparam logic [23:0] SlvSpmOffset = 24'h00_0000;
  localparam logic [23:0] SlvPeriphOffset = 24'h20_0000;
  localparam int unsigned SlvWindowBits = 24;

  // Register targets, one 4 KiB page each above PeriphBase.
  typedef enum logic [7:0] {
    PageClusterCtrl = 8'h00,
    PageHmr         = 8'h01,
    PageRecovery    = 8'h02,
    PageEvent       = 8'h03,
    PageIrqCtrl     = 8'h04,
    PageWq          = 8'h05,
    PageDma         = 8'h06,
    PageFabric      = 8'h07,
    PageSpm         = 8'h08,
    PageCoreAlias   = 8'h0F   // decodes to the requester's own registers
  } dl_page_e;

  // Work-queue push page of the slave port (not on the register bus): queue q takes 64-bit
  // pushes at offsets WqPushWindow * q .. WqPushWindow * (q + 1) - 8 of this page.
  localparam logic [7:0] PageWqPush = 8'h10;
  localparam int unsigned WqPushWindow = 512;

  // Sub-windows of the per-core alias page.
  localparam logic [11:0] AliasEventOffset = 12'h000;
  localparam logic [11:0] AliasWqOffset = 12'h400;
  localparam logic [11:0] AliasIrqOffset = 12'h800;

  typedef enum logic [1:0] {
    RegionHole   = 2'd0,
    RegionSpm    = 2'd1,
    RegionPeriph = 2'd2,
    RegionFabric = 2'd3
  } dl_region_e;

  // ---------------------------------------------------------------------------------------------
  // Derived values
  // ---------------------------------------------------------------------------------------------

  function automatic int unsigned dl_spm_bytes(dl_cfg_t cfg);
    return cfg.NumBanks * cfg.BankWords * 4;
  endfunction

  function automatic int unsigned dl_num_pairs(dl_cfg_t cfg);
    return cfg.NumCores / 2;
  endfunction

  function automatic int unsigned dl_num_triples(dl_cfg_t cfg);
    return cfg.NumCores / 3;
  endfunction

  function automatic int unsigned dl_group_slots(dl_cfg_t cfg);
    return cfg.NumCores / 2;
  endfunction

  function automatic int unsigned dl_spm_ports(dl_cfg_t cfg);
    return cfg.NumCores + cfg.DmaWordPorts + 2;
  endfunction

  function automatic int unsigned dl_l0_lines(dl_cfg_t cfg);
    return cfg.L0Bytes / cfg.LineBytes;
  endfunction

  function automatic int unsigned dl_l1_sets(dl_cfg_t cfg);
    return cfg.L1Bytes / (cfg.LineBytes * cfg.L1Ways);
  endfunction

  function automatic int unsigned dl_line_beats(dl_cfg_t cfg);
    return cfg.LineBytes * 8 / cfg.MstDataBits;
  endfunction

  // Register-bus requesters: core slots, two slave-port lanes, the debug module.
  function automatic int unsigned dl_reg_srcs(dl_cfg_t cfg);
    return cfg.NumCores + 3;
  endfunction

  function automatic bit dl_is_pow2(int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  // Region of a core-view address.
  function automatic dl_region_e dl_decode_region(dl_cfg_t cfg, logic [31:0] addr);
    if (addr[31]) begin
      return RegionFabric;
    end
    if ((addr >= SpmBase) && (addr < SpmBase + dl_spm_bytes(cfg))) begin
      return RegionSpm;
    end
    if ((addr >= PeriphBase) && (addr <= PeriphEnd)) begin
      return RegionPeriph;
    end
    return RegionHole;
  endfunction

  // Pair k is (k, k + N/2); triple k is (k, k + N/3, k + 2N/3).
  function automatic int unsigned dl_pair_member(dl_cfg_t cfg, int unsigned pair, int unsigned m);
    return pair + m * (cfg.NumCores / 2);
  endfunction

  function automatic int unsigned dl_triple_member(dl_cfg_t cfg, int unsigned triple,
                                                   int unsigned m);
    return triple + m * (cfg.NumCores / 3);
  endfunction

  // Configuration check, called by every module that takes the configuration.
  function automatic bit dl_cfg_valid(dl_cfg_t cfg);
    bit ok;
    ok = 1'b1;
    ok &= (cfg.NumCores >= 3) && (cfg.NumCores <= MaxCores) && (cfg.NumCores % 3 == 0);
    ok &= dl_is_pow2(cfg.NumBanks) && dl_is_pow2(cfg.BankWords);
    ok &= (dl_spm_bytes(cfg) <= 32'h0020_0000);
    ok &= (cfg.LineBytes == 32);
    ok &= dl_is_pow2(cfg.L0Bytes) && (cfg.L0Bytes >= 2 * cfg.LineBytes);
    ok &= dl_is_pow2(cfg.L1Bytes) && dl_is_pow2(cfg.L1Ways) && (cfg.L1Ways >= 2);
    ok &= dl_is_pow2(dl_l1_sets(cfg));
    ok &= (cfg.L1Mshrs >= 1) && (cfg.L1Mshrs <= 8);
    ok &= (cfg.MstDataBits == 64) || (cfg.MstDataBits == 128);
    ok &= (cfg.SlvDataBits == 64);
    ok &= (cfg.DmaWordPorts == cfg.MstDataBits / 32);
    ok &= (cfg.DmaChannels >= 1) && (cfg.DmaChannels <= 4);
    ok &= (cfg.DmaBursts >= 1) && (cfg.DmaBursts <= 8);
    ok &= (cfg.AxiAddrBits == 40) && (cfg.SlvIdBits == 4) && (cfg.MstIdBits == 6);
    ok &= (cfg.MaxBurstBeats == 16);
    ok &= (cfg.NumQueues >= 1) && (cfg.NumQueues <= 8) && dl_is_pow2(cfg.QueueDepth);
    ok &= (cfg.NumClasses >= 2) && (cfg.NumClasses <= MaxClasses);
    ok &= (cfg.PmpRegions <= MaxPmpRegions) && (cfg.PmpRegions % 4 == 0);
    ok &= dl_is_pow2(cfg.BhtEntries) && dl_is_pow2(cfg.BtbEntries) && (cfg.RasDepth == 4);
    ok &= (cfg.NumBarriers >= 1) && (cfg.NumBarriers <= 8);
    ok &= (cfg.NumBackupSets == cfg.NumCores / 2);
    ok &= (cfg.NumIrqLines == 64) && (cfg.NumIrqPrio == 8);
    ok &= (cfg.NumHpmCounters <= MaxHpmCounters) && (cfg.NumTriggers == 2);
    ok &= (cfg.ReplayEntries >= 2) && (cfg.ReplayEntries <= 8);
    ok &= (dl_spm_ports(cfg) <= (1 << SpmPortIdBits));
    ok &= (dl_reg_srcs(cfg) <= (1 << RegSrcBits));
    return ok;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Core fetch port (core <-> L0)
  // ---------------------------------------------------------------------------------------------

  // Request: valid/ready. addr is 8-byte aligned. Responses return in request order, the first
  // no earlier than the cycle after acceptance. kill discards every accepted request whose
  // response has not been delivered; a request presented in the kill cycle is a new request.
  typedef struct packed {logic [31:0] addr;} dl_fetch_req_t;

  typedef struct packed {
    logic [FetchBits-1:0] data;
    logic                 err;   // refill error: instruction access fault if executed
  } dl_fetch_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Data port (core -> data router -> scratchpad / register bus / fabric)
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [3:0] {
    AmoNone = 4'd0,
    AmoLr   = 4'd1,
    AmoSc   = 4'd2,
    AmoSwap = 4'd3,
    AmoAdd  = 4'd4,
    AmoXor  = 4'd5,
    AmoAnd  = 4'd6,
    AmoOr   = 4'd7,
    AmoMin  = 4'd8,
    AmoMax  = 4'd9,
    AmoMinu = 4'd10,
    AmoMaxu = 4'd11
  } dl_amo_e;

  // Request: valid/gnt in the same cycle. An ungranted request may change or be withdrawn.
  // cancel is valid in the grant cycle only and arrives late in it: a cancelled access has no side
  // effect anywhere (no write, no AMO, no pop, no claim) but still returns one response, whose
  // content is ignored. Every granted request returns exactly one response, in order.
  // Sub-word accesses are naturally aligned; be gives the bytes of the addressed word.
  typedef struct packed {
    logic [31:0] addr;
    logic        we;
    logic [3:0]  be;
    logic [31:0] wdata;
    dl_amo_e     amo;    // AmoNone for plain loads and stores; AMOs carry we = 1
  } dl_data_req_t;

  typedef struct packed {
    logic [31:0] rdata;  // load data; old value for AMOs; 0 (success) or 1 for SC
    logic        err;    // access fault
  } dl_data_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Scratchpad port (dl_spm requester side): the data request plus its class, per port
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    dl_data_req_t         req;
    logic [ClassBits-1:0] qos_class;
  } dl_spm_req_t;

  typedef dl_data_rsp_t dl_spm_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Register bus (dl_periph_xbar -> register targets)
  // ---------------------------------------------------------------------------------------------

  // Request valid/ready; response valid/ready, tagged with the requester. Each requester has at
  // most one access outstanding, so a target may answer requesters in any order and may hold one
  // requester (blocking read) while answering the others.
  typedef struct packed {
    logic [PageBits-1:0]   offset;    // byte offset inside the target's page
    logic                  we;
    logic [3:0]            be;
    logic [31:0]           wdata;
    logic [RegSrcBits-1:0] src;       // requester: core slot, slave lane or debug module
    logic                  try_only;  // blocking registers answer at once (try-pop)
  } dl_reg_req_t;

  typedef struct packed {
    logic [31:0]           rdata;
    logic                  err;    // SLVERR to the slave port, access fault to a core
    logic [RegSrcBits-1:0] src;
  } dl_reg_rsp_t;

  // Blocking reads (unit interfaces, Blocking reads, park and withdraw): register-bus targets
  // that hold a blocking read answer it, once withdrawn, with this value and no side effect.
  localparam logic [31:0] RegRetryValue = 32'hFFFF_FFFF;

  // Work-queue push port (dl_fabric slave side -> dl_wq): one 64-bit descriptor per transfer.
  typedef struct packed {
    logic [2:0]  queue_idx;
    logic [63:0] data;
  } dl_wq_push_t;

  // ---------------------------------------------------------------------------------------------
  // Event lines of dl_event (unit interfaces, Event lines and host interrupt sources)
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned NumEventLines = 32;
  localparam int unsigned EvLineSoftware0 = 0;  // 8 software events
  localparam int unsigned EvLineDma0 = 8;  // descriptor done, one per DMA channel (4)
  localparam int unsigned EvLineWq0 = 12;  // queue q became non-empty or crossed its high mark (8)
  localparam int unsigned EvLineGroup0 = 20;  // group slot g: mode change or recovery done (4)

  // Host interrupt sources of dl_cluster_ctrl (IRQ_STATUS bits).
  localparam int unsigned HostIrqHmr = 0;
  localparam int unsigned HostIrqRecovery = 1;
  localparam int unsigned HostIrqWq = 2;
  localparam int unsigned HostIrqDma = 3;
  localparam int unsigned HostIrqEvent = 4;

  // ---------------------------------------------------------------------------------------------
  // Core interrupt and control inputs
  // ---------------------------------------------------------------------------------------------

  // Platform interrupts (mip[16 + i]) driven by the event unit.
  localparam int unsigned IrqPlatHelper = 0;  // split-lock helper interrupt from dl_hmr
  localparam int unsigned IrqPlatRecovery = 1;  // software re-synchronization (dl_recovery)
  localparam int unsigned IrqPlatEvent = 2;  // an unmasked event is in the core's buffer

  typedef struct packed {
    logic        software;  // mip.MSIP
    logic        timer;     // mip.MTIP
    logic        external;  // mip.MEIP
    logic [15:0] platform;  // mip[31:16]
  } dl_irq_t;

  // ---------------------------------------------------------------------------------------------
  // Core debug port (debug module <-> core)
  // ---------------------------------------------------------------------------------------------

  // Register access while halted: valid/ready, response one or more cycles later, in order.
  // regno follows the abstract command numbering: 0x0000-0x0FFF CSRs, 0x1000-0x101F GPRs.
  typedef struct packed {
    logic        write;
    logic [15:0] regno;
    logic [31:0] wdata;
  } dl_dbg_reg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;    // not halted, or no such register
  } dl_dbg_reg_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // State backup and restore (core -> hmr -> recovery -> core)
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PrivUser    = 2'b00,
    PrivMachine = 2'b11
  } dl_priv_e;

  // Architectural machine state that a rollback restores: every machine CSR with state, the
  // privilege level and the counters. PMP fields are sized for MaxPmpRegions; unused ones are 0.
  typedef struct packed {
    dl_priv_e                        priv;
    logic                            mstatus_mie;
    logic                            mstatus_mpie;
    dl_priv_e                        mstatus_mpp;
    logic                            mstatus_mprv;
    logic [31:0]                     mtvec;
    logic [31:0]                     mepc;
    logic [31:0]                     mcause;
    logic [31:0]                     mtval;
    logic [31:0]                     mscratch;
    logic [31:0]                     mie;
    logic [31:0]                     mcounteren;
    logic [31:0]                     mcountinhibit;
    logic [63:0]                     mcycle;
    logic [63:0]                     minstret;
    logic [MaxHpmCounters-1:0][4:0]  mhpmevent;
    logic [MaxHpmCounters-1:0][63:0] mhpmcounter;
    logic [MaxPmpRegions-1:0][7:0]   pmpcfg;
    logic [MaxPmpRegions-1:0][31:0]  pmpaddr;
  } dl_csr_state_t;

  localparam int unsigned CsrStateBits = $bits(dl_csr_state_t);

  // Reported every cycle from a register: the register-file writes of the previous cycle's
  // commits (slot 0 older), the machine state after them, the PC of the next instruction to
  // commit (where a rollback resumes), and mem_retire: among those commits the instruction of
  // the oldest granted, uncancelled data access left WB (committed or trapped on it). Such an
  // instruction always leaves WB by its commit or its own trap, never by an interrupt.
  typedef struct packed {
    logic             mem_retire;
    logic [1:0]       rf_we;
    logic [1:0][4:0]  rf_waddr;
    logic [1:0][31:0] rf_wdata;
    dl_csr_state_t    csr;
    logic [31:0]      next_pc;
  } dl_backup_t;

  // Applied only while the core is held after a synchronous clear: two register-file words per
  // cycle, the machine state and the PC in any of those cycles. Fetch resumes at pc on release.
  typedef struct packed {
    logic [1:0]       rf_we;
    logic [1:0][4:0]  rf_waddr;
    logic [1:0][31:0] rf_wdata;
    logic             csr_we;
    dl_csr_state_t    csr;
    logic             pc_we;
    logic [31:0]      pc;
  } dl_restore_t;

  // ---------------------------------------------------------------------------------------------
  // Commit trace (verification only; not compared by the redundancy unit)
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic        valid;       // an instruction retired, or trapped, in this slot
    logic [31:0] pc;
    logic [31:0] insn;        // as fetched: the low 16 bits for a compressed instruction
    logic        compressed;
    dl_priv_e    priv;        // privilege the instruction executed in
    logic        rd_we;       // register written (never for x0)
    logic [4:0]  rd;
    logic [31:0] rd_wdata;
    logic        mem_we;      // store, AMO or successful SC
    logic [31:0] mem_addr;    // byte address computed by the instruction
    logic [31:0] mem_wdata;   // value written, right-aligned (store data masked to its size)
    logic [3:0]  mem_be;      // bytes of the addressed word written
    logic        trap;        // the instruction did not retire but trapped
    logic [31:0] cause;
  } dl_trace_t;

  // ---------------------------------------------------------------------------------------------
  // Fault reporting (per group slot)
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [3:0] {
    FaultNone          = 4'd0,
    FaultDualMismatch  = 4'd1,  // pair mismatch, recovered by rollback
    FaultTripleOutvote = 4'd2,  // one core of a triple outvoted
    FaultBackupCorr    = 4'd3,  // correctable backup word, corrected on restore
    FaultBackupUncorr  = 4'd4,  // uncorrectable backup word: software recovery or held group
    FaultReplay        = 4'd5,  // re-executed access did not match its replay-log entry
    FaultRecoveryAgain = 4'd6,  // second mismatch during recovery, sequence restarted
    FaultModeReject    = 4'd7   // overlapping groups requested
  } dl_fault_e;

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
