// dl_core_csr: the machine-mode CSR file of dl_core: privilege level, mstatus (MIE, MPIE, MPP,
// MPRV), misa, mtvec (direct and vectored), mepc, mcause, mtval, mscratch, mie/mip (platform
// interrupts in bits 16..31), mcounteren, mcountinhibit, the 64-bit mcycle, minstret and
// mhpmcounter3.. with mhpmevent, their user aliases, the identification CSRs and the PMP CSRs
// with lock rules. Also trap entry and mret, interrupt selection (MEI > MSI > MTI > platform
// 31 down to 16) and the restore port.
// The state is one dl_csr_state_t register, whose counter fields hold the value before a
// pending increment (below); state_o is the state now (reported on the backup port): register
// outputs, the counters selected among registers by their registered pending increment.
// Counters: each keeps registered copies of its value plus 1 and 2 (minstret: plus 1 to 4) and
// the increment of the last cycle as pending, so that the late enables (hold_i, events, the
// retire count) only select among registers on the way to every register.
// Latency: reads combinational; writes, traps and counters take effect at the clock edge.
// Priority of updates in one cycle: restore, trap, mret, debug resume, CSR write; a CSR write
// to either half of a counter wins over the whole counter's increment in that cycle.
module dl_core_csr
  import dl_core_backend_pkg::*;
#(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic                  [            31:0] hart_id_i,
  input  dl_pkg::dl_irq_t                          irq_i,
  // CSR access (instruction in WB or debug module)
  input  csr_acc_t                                 acc_i,
  output logic                  [            31:0] acc_rdata_o,
  output logic                                     acc_hit_o,
  output logic                                     acc_denied_o,   // U-mode counter
  // trap entry and return
  input  logic                                     trap_i,
  input  logic                  [            31:0] trap_cause_i,
  input  logic                  [            31:0] trap_epc_i,
  input  logic                  [            31:0] trap_tval_i,
  output logic                  [            31:0] trap_vector_o,
  input  logic                                     mret_i,
  input  logic                                     resume_i,       // leave debug mode
  input  dl_pkg::dl_priv_e                         resume_priv_i,
  // counters
  input  logic                                     count_en_i,
  input  logic                  [             1:0] retire_i,       // 0, 1 or 2
  input  logic                  [NumHpmEvents-1:0] events_i,
  // restore
  input  logic                                     restore_we_i,
  input  dl_pkg::dl_csr_state_t                    restore_i,
  // state
  output dl_pkg::dl_csr_state_t                    state_o,
  output dl_pkg::dl_priv_e                         data_priv_o,    // MPRV applied
  output logic                                     irq_req_o,      // take an interrupt
  output logic                  [             4:0] irq_cause_o,
  output logic                                     irq_wake_o      // pending & enabled
);

  import dl_pkg::*;

  if (!dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_csr: invalid configuration");
  end

  localparam int unsigned NumHpm = Cfg.NumHpmCounters;
  localparam int unsigned NumPmp = Cfg.PmpRegions;

  // CSR addresses
  localparam logic [11:0] CsrMstatus = 12'h300;
  localparam logic [11:0] CsrMisa = 12'h301;
  localparam logic [11:0] CsrMie = 12'h304;
  localparam logic [11:0] CsrMtvec = 12'h305;
  localparam logic [11:0] CsrMcounteren = 12'h306;
  localparam logic [11:0] CsrMstatush = 12'h310;
  localparam logic [11:0] CsrMcountinhib = 12'h320;
  localparam logic [11:0] CsrMscratch = 12'h340;
  localparam logic [11:0] CsrMepc = 12'h341;
  localparam logic [11:0] CsrMcause = 12'h342;
  localparam logic [11:0] CsrMtval = 12'h343;
  localparam logic [11:0] CsrMip = 12'h344;
  localparam logic [11:0] CsrMvendorid = 12'hF11;
  localparam logic [11:0] CsrMarchid = 12'hF12;
  localparam logic [11:0] CsrMimpid = 12'hF13;
  localparam logic [11:0] CsrMhartid = 12'hF14;
  localparam logic [11:0] CsrMconfigptr = 12'hF15;
  localparam logic [11:0] CsrMcycle = 12'hB00;
  localparam logic [11:0] CsrMinstret = 12'hB02;
  localparam logic [11:0] CsrMcycleh = 12'hB80;
  localparam logic [11:0] CsrMinstreth = 12'hB82;
  // ranges by their upper bits
  localparam logic [11:0] CsrPmpcfg0 = 12'h3A0;  // pmpcfg0..3
  localparam logic [11:0] CsrPmpaddr0 = 12'h3B0;  // pmpaddr0..15
  localparam logic [6:0] CsrMhpmeventHi = 7'b0011_001;  // 0x320..0x33F
  localparam logic [6:0] CsrMcounterHi = 7'b1011_000;  // 0xB00..0xB1F
  localparam logic [6:0] CsrMcounterhHi = 7'b1011_100;  // 0xB80..0xB9F
  localparam logic [6:0] CsrUcounterHi = 7'b1100_000;  // 0xC00..0xC1F
  localparam logic [6:0] CsrUcounterhHi = 7'b1100_100;  // 0xC80..0xC9F

  // counter index numbers inside the 32-entry counter ranges
  localparam int unsigned IdxCycle = 0;
  localparam int unsigned IdxTime = 1;
  localparam int unsigned IdxInstret = 2;
  localparam int unsigned IdxHpm3 = 3;

  // misa: MXL = 1 (32 bits), A, C, I, M, U
  localparam logic [31:0] MisaValue = 32'h4010_1105;
  localparam logic [31:0] MieMask = 32'hFFFF_0888;
  // mtvec: mode 0 (direct) or 1 (vectored); bit 1 reads 0
  localparam logic [31:0] MtvecMask = 32'hFFFF_FFFD;
  localparam logic [31:0] CounterMask = 32'((64'd1 << (IdxHpm3 + NumHpm)) - 1) &
                                        ~(32'd1 << IdxTime);

  // mstatus bits
  localparam int unsigned MstatusMie = 3;
  localparam int unsigned MstatusMpie = 7;
  localparam int unsigned MstatusMppLo = 11;
  localparam int unsigned MstatusMprv = 17;

  // pmpcfg fields
  localparam int unsigned PmpR = 0;
  localparam int unsigned PmpW = 1;
  localparam int unsigned PmpL = 7;
  localparam logic [1:0] PmpModeTor = 2'b01;
  localparam logic [7:0] PmpCfgMask = 8'b1001_1111;

  localparam int unsigned IrqMsi = 3;
  localparam int unsigned IrqMti = 7;
  localparam int unsigned IrqMei = 11;
  localparam int unsigned IrqPlatformLo = 16;

  dl_csr_state_t state_q;  // counters: the value before the pending increment
  dl_csr_state_t state_cur;  // the state now
  dl_csr_state_t state_d;  // the state after this cycle, counters apart
  dl_csr_state_t state_reg_d;  // what state_q loads

  // ---------------------------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------------------------

  logic [31:0] mip;
  always_comb begin
    mip         = '0;
    mip[IrqMsi] = irq_i.software;
    mip[IrqMti] = irq_i.timer;
    mip[IrqMei] = irq_i.external;
    mip[31:16]  = irq_i.platform;
  end

  logic [31:0] irq_pending;
  assign irq_pending = mip & state_q.mie;
  assign irq_wake_o  = |irq_pending;
  assign irq_req_o   = (|irq_pending) && ((state_q.priv == PrivUser) || state_q.mstatus_mie);

  always_comb begin
    irq_cause_o = 5'(IrqMti);
    for (int i = IrqPlatformLo; i < 32; i++) begin
      if (irq_pending[i]) irq_cause_o = 5'(i);
    end
    if (irq_pending[IrqMti]) irq_cause_o = 5'(IrqMti);
    if (irq_pending[IrqMsi]) irq_cause_o = 5'(IrqMsi);
    if (irq_pending[IrqMei]) irq_cause_o = 5'(IrqMei);
  end

  // Vectored mode applies to interrupts only.
  always_comb begin
    trap_vector_o = {state_q.mtvec[31:2], 2'b00};
    if (state_q.mtvec[0] && trap_cause_i[31]) begin
      trap_vector_o = {state_q.mtvec[31:2], 2'b00} + {25'd0, trap_cause_i[4:0], 2'b00};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------------------------

  logic [31:0] mstatus_value;
  always_comb begin
    mstatus_value                              = '0;
    mstatus_value[MstatusMie]                  = state_q.mstatus_mie;
    mstatus_value[MstatusMpie]                 = state_q.mstatus_mpie;
    mstatus_value[MstatusMppLo+1:MstatusMppLo] = state_q.mstatus_mpp;
    mstatus_value[MstatusMprv]                 = state_q.mstatus_mprv;
  end

  logic [4:0] acc_idx;
  assign acc_idx = acc_i.addr[4:0];

  // 64-bit counter by its index in the counter ranges (0 cycle, 2 instret, 3.. hpm)
  function automatic logic [63:0] counter(input logic [63:0] cycle, input logic [63:0] instret,
                                          input logic [MaxHpmCounters-1:0][63:0] hpm,
                                          input logic [4:0] idx);
    logic [63:0] value;
    value = '0;
    if (idx == 5'(IdxCycle)) value = cycle;
    if (idx == 5'(IdxInstret)) value = instret;
    for (int k = 0; k < NumHpm; k++) begin
      if (idx == 5'(IdxHpm3 + k)) value = hpm[k];
    end
    return value;
  endfunction

  logic [63:0] acc_counter;
  assign acc_counter = counter(
    state_cur.mcycle, state_cur.minstret, state_cur.mhpmcounter, acc_idx
  );


  always_comb begin
    acc_rdata_o  = '0;
    acc_hit_o    = 1'b1;
    acc_denied_o = 1'b0;
    case (acc_i.addr)
      CsrMstatus:     acc_rdata_o = mstatus_value;
      CsrMstatush:    acc_rdata_o = '0;
      CsrMisa:        acc_rdata_o = MisaValue;
      CsrMie:         acc_rdata_o = state_q.mie;
      CsrMtvec:       acc_rdata_o = state_q.mtvec;
      CsrMcounteren:  acc_rdata_o = state_q.mcounteren;
      CsrMcountinhib: acc_rdata_o = state_q.mcountinhibit;
      CsrMscratch:    acc_rdata_o = state_q.mscratch;
      CsrMepc:        acc_rdata_o = state_q.mepc;
      CsrMcause:      acc_rdata_o = state_q.mcause;
      CsrMtval:       acc_rdata_o = state_q.mtval;
      CsrMip:         acc_rdata_o = mip;
      CsrMvendorid:   acc_rdata_o = '0;
      CsrMarchid:     acc_rdata_o = '0;
      CsrMimpid:      acc_rdata_o = '0;
      CsrMhartid:     acc_rdata_o = hart_id_i;
      CsrMconfigptr:  acc_rdata_o = '0;
      default: begin
        acc_hit_o = 1'b0;
        if ((acc_i.addr[11:5] == CsrMhpmeventHi) && (acc_idx >= 5'(IdxHpm3))) begin
          acc_hit_o = 1'b1;
          for (int k = 0; k < NumHpm; k++) begin
            if (acc_idx == 5'(IdxHpm3 + k)) acc_rdata_o = 32'(state_q.mhpmevent[k]);
          end
        end
        if (acc_i.addr[11:2] == CsrPmpcfg0[11:2]) begin
          acc_hit_o = 1'b1;
          for (int b = 0; b < 4; b++) begin
            acc_rdata_o[8*b+:8] = state_q.pmpcfg[4*acc_i.addr[1:0]+b];
          end
        end
        if (acc_i.addr[11:4] == CsrPmpaddr0[11:4]) begin
          acc_hit_o   = 1'b1;
          acc_rdata_o = state_q.pmpaddr[acc_i.addr[3:0]];
        end
        if ((acc_i.addr[11:5] == CsrMcounterHi) || (acc_i.addr[11:5] == CsrUcounterHi)) begin
          acc_hit_o   = (acc_idx != 5'(IdxTime));
          acc_rdata_o = acc_counter[31:0];
        end
        if ((acc_i.addr[11:5] == CsrMcounterhHi) || (acc_i.addr[11:5] == CsrUcounterhHi)) begin
          acc_hit_o   = (acc_idx != 5'(IdxTime));
          acc_rdata_o = acc_counter[63:32];
        end
        if (((acc_i.addr[11:5] == CsrUcounterHi) || (acc_i.addr[11:5] == CsrUcounterhHi)) &&
            (state_q.priv == PrivUser) && !state_q.mcounteren[acc_idx]) begin
          acc_denied_o = 1'b1;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------

  // A PMP entry ignores writes when locked; so does the address below a locked TOR entry.
  function automatic logic pmpaddr_locked(input logic [MaxPmpRegions-1:0][7:0] cfg,
                                          input int unsigned i);
    logic locked;
    locked = cfg[i][PmpL];
    if (i + 1 < NumPmp) begin
      locked |= cfg[i+1][PmpL] && (cfg[i+1][4:3] == PmpModeTor);
    end
    return locked;
  endfunction

  function automatic logic [7:0] pmpcfg_legal(input logic [7:0] value);
    logic [7:0] cfg;
    cfg = value & PmpCfgMask;
    // W without R is reserved: W reads 0 then
    if (!cfg[PmpR]) cfg[PmpW] = 1'b0;
    return cfg;
  endfunction

  // Counters. Per counter: the register V (in state_q), registered sums V + 1 .. V + N and the
  // pending increment P of the last cycle; the value now is V + P, a select among registers.
  // The registers load V + P, V + P + 1, .. (selects, and one add on the highest sum only) and
  // this cycle's increment as the new P, so no late enable reaches an adder. A CSR write loads
  // the written value and its sums (adders behind the write data, from registers). A restore
  // loads V only and clears P; the sums are
  // recomputed from V in the next cycle (restore_fix_q), in which the core is still held.

  // the value with the half selected by high replaced by wdata
  function automatic logic [63:0] counter_write(input logic [63:0] value, input logic high,
                                                input logic [31:0] wdata);
    return high ? {wdata, value[31:0]} : {value[63:32], wdata};
  endfunction

  logic restore_fix_q;  // the sums are recomputed from V in this cycle

  // mcycle and the HPM counters: one count a cycle at most (sums V + 1, V + 2)
  localparam int unsigned NumCnt1 = 1 + MaxHpmCounters;  // index 0 mcycle, 1 + k hpm k
  logic [NumCnt1-1:0][63:0] cnt_v;  // V
  logic [NumCnt1-1:0][63:0] cnt_now;  // V + P
  logic [NumCnt1-1:0][63:0] cnt_inc1_q;
  logic [NumCnt1-1:0][63:0] cnt_inc2_q;
  logic [NumCnt1-1:0][63:0] cnt_inc1_d;
  logic [NumCnt1-1:0][63:0] cnt_inc2_d;
  logic [NumCnt1-1:0][63:0] cnt_v_d;
  logic [NumCnt1-1:0]       cnt_pend_q;
  logic [NumCnt1-1:0]       cnt_pend_d;
  logic [NumCnt1-1:0]       cnt_en;  // counts this cycle (late)
  logic [NumCnt1-1:0]       cnt_wr;  // a CSR write to either half this cycle
  logic [NumCnt1-1:0]       cnt_wr_high;
  logic [NumCnt1-1:0]       cnt_exists;

  // minstret: up to two a cycle (sums V + 1 .. V + 4)
  logic [       63:0]       ir_now;
  logic [       63:0]       ir_write;
  logic [       63:0]       ir_v_d;
  logic [        4:1][63:0] ir_inc_q;
  logic [        4:1][63:0] ir_inc_d;
  logic [        1:0]       ir_pend_q;
  logic [        1:0]       ir_pend_d;
  logic [        1:0]       ir_count;  // retired and counted this cycle (late)
  logic                     ir_wr;
  logic                     ir_wr_high;

  // The values now depend on registers only (the CSR read takes them).
  always_comb begin
    cnt_v[0]      = state_q.mcycle;
    cnt_exists[0] = 1'b1;
    for (int k = 0; k < MaxHpmCounters; k++) begin
      cnt_v[1+k]      = state_q.mhpmcounter[k];
      cnt_exists[1+k] = (k < NumHpm);
    end
    for (int c = 0; c < NumCnt1; c++) begin
      cnt_now[c] = cnt_pend_q[c] ? cnt_inc1_q[c] : cnt_v[c];
    end
    case (ir_pend_q)
      2'd1:    ir_now = ir_inc_q[1];
      2'd2:    ir_now = ir_inc_q[2];
      default: ir_now = state_q.minstret;
    endcase
  end

  always_comb begin
    cnt_en[0]      = count_en_i && !state_q.mcountinhibit[IdxCycle];
    cnt_wr[0]      = acc_i.we && ((acc_i.addr == CsrMcycle) || (acc_i.addr == CsrMcycleh));
    cnt_wr_high[0] = (acc_i.addr == CsrMcycleh);
    for (int k = 0; k < MaxHpmCounters; k++) begin
      cnt_en[1+k]      = cnt_exists[1+k] && count_en_i && !state_q.mcountinhibit[IdxHpm3+k] &&
                         events_i[state_q.mhpmevent[k]];
      cnt_wr[1+k]      = acc_i.we && ((acc_i.addr == (CsrMcycle + 12'(IdxHpm3 + k))) ||
                                      (acc_i.addr == (CsrMcycleh + 12'(IdxHpm3 + k))));
      cnt_wr_high[1+k] = (acc_i.addr == (CsrMcycleh + 12'(IdxHpm3 + k)));
    end
    for (int c = 0; c < NumCnt1; c++) begin
      logic [63:0] written;
      written = counter_write(cnt_now[c], cnt_wr_high[c], acc_i.wdata);
      cnt_v_d[c] = cnt_wr[c] ? written : cnt_now[c];
      cnt_pend_d[c] = cnt_en[c] && !cnt_wr[c] && !restore_we_i;
      if (cnt_wr[c]) begin
        cnt_inc1_d[c] = written + 64'd1;
        cnt_inc2_d[c] = written + 64'd2;
      end else if (restore_fix_q) begin
        cnt_inc1_d[c] = cnt_v[c] + 64'd1;
        cnt_inc2_d[c] = cnt_v[c] + 64'd2;
      end else begin
        cnt_inc1_d[c] = cnt_pend_q[c] ? cnt_inc2_q[c] : cnt_inc1_q[c];
        cnt_inc2_d[c] = cnt_pend_q[c] ? cnt_inc2_q[c] + 64'd1 : cnt_inc2_q[c];
      end
      if (!cnt_exists[c]) begin
        cnt_inc1_d[c] = '0;
        cnt_inc2_d[c] = '0;
      end
    end
  end

  always_comb begin
    ir_count   = (count_en_i && !state_q.mcountinhibit[IdxInstret]) ? retire_i : 2'd0;
    ir_wr      = acc_i.we && ((acc_i.addr == CsrMinstret) || (acc_i.addr == CsrMinstreth));
    ir_wr_high = (acc_i.addr == CsrMinstreth);
    ir_write   = counter_write(ir_now, ir_wr_high, acc_i.wdata);
    ir_v_d     = ir_wr ? ir_write : ir_now;
    ir_pend_d  = (ir_wr || restore_we_i) ? 2'd0 : ir_count;
    for (int n = 1; n <= 4; n++) begin
      if (ir_wr) begin
        ir_inc_d[n] = ir_write + 64'(n);
      end else if (restore_fix_q) begin
        ir_inc_d[n] = state_q.minstret + 64'(n);
      end else begin
        case (ir_pend_q)
          2'd1:    ir_inc_d[n] = (n < 4) ? ir_inc_q[n+1] : ir_inc_q[4] + 64'd1;
          2'd2:    ir_inc_d[n] = (n < 3) ? ir_inc_q[n+2] : ir_inc_q[4] + 64'(n - 2);
          default: ir_inc_d[n] = ir_inc_q[n];
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_fix_q <= 1'b0;
      cnt_pend_q    <= '0;
      ir_pend_q     <= 2'd0;
      for (int c = 0; c < NumCnt1; c++) begin
        cnt_inc1_q[c] <= 64'd1;
        cnt_inc2_q[c] <= 64'd2;
      end
      for (int n = 1; n <= 4; n++) ir_inc_q[n] <= 64'(n);
    end else begin
      restore_fix_q <= restore_we_i;
      cnt_pend_q    <= cnt_pend_d;
      cnt_inc1_q    <= cnt_inc1_d;
      cnt_inc2_q    <= cnt_inc2_d;
      ir_pend_q     <= ir_pend_d;
      ir_inc_q      <= ir_inc_d;
    end
  end

  // The state now: the registers with the pending increments applied.
  always_comb begin
    state_cur          = state_q;
    state_cur.mcycle   = cnt_now[0];
    state_cur.minstret = ir_now;
    for (int k = 0; k < MaxHpmCounters; k++) begin
      state_cur.mhpmcounter[k] = cnt_now[1+k];
    end
  end

  always_comb begin
    // counters: state_reg_d below takes them from cnt_v_d / ir_v_d
    state_d = state_cur;

    if (acc_i.we) begin
      case (acc_i.addr)
        CsrMstatus: begin
          state_d.mstatus_mie = acc_i.wdata[MstatusMie];
          state_d.mstatus_mpie = acc_i.wdata[MstatusMpie];
          state_d.mstatus_mpp  = (acc_i.wdata[MstatusMppLo+1:MstatusMppLo] == 2'b11) ?
                                 PrivMachine : PrivUser;
          state_d.mstatus_mprv = acc_i.wdata[MstatusMprv];
        end
        CsrMie:         state_d.mie = acc_i.wdata & MieMask;
        CsrMtvec:       state_d.mtvec = acc_i.wdata & MtvecMask;
        CsrMcounteren:  state_d.mcounteren = acc_i.wdata & CounterMask;
        CsrMcountinhib: state_d.mcountinhibit = acc_i.wdata & CounterMask;
        CsrMscratch:    state_d.mscratch = acc_i.wdata;
        CsrMepc:        state_d.mepc = {acc_i.wdata[31:1], 1'b0};
        CsrMcause:      state_d.mcause = acc_i.wdata;
        CsrMtval:       state_d.mtval = acc_i.wdata;
        default: begin
          for (int k = 0; k < NumHpm; k++) begin
            if (acc_i.addr == (CsrMcountinhib + 12'(IdxHpm3 + k))) begin
              state_d.mhpmevent[k] = acc_i.wdata[4:0];
            end
          end
          for (int i = 0; i < NumPmp; i++) begin
            if ((acc_i.addr == (CsrPmpcfg0 + 12'(i / 4))) && !state_q.pmpcfg[i][PmpL]) begin
              state_d.pmpcfg[i] = pmpcfg_legal(acc_i.wdata[8*(i%4)+:8]);
            end
            if ((acc_i.addr == (CsrPmpaddr0 + 12'(i))) && !pmpaddr_locked(state_q.pmpcfg, i)) begin
              state_d.pmpaddr[i] = acc_i.wdata;
            end
          end
        end
      endcase
    end

    if (resume_i) begin
      state_d.priv = resume_priv_i;
    end

    if (mret_i) begin
      state_d.priv         = state_q.mstatus_mpp;
      state_d.mstatus_mie  = state_q.mstatus_mpie;
      state_d.mstatus_mpie = 1'b1;
      state_d.mstatus_mpp  = PrivUser;
      if (state_q.mstatus_mpp != PrivMachine) state_d.mstatus_mprv = 1'b0;
    end

    if (trap_i) begin
      state_d.priv         = PrivMachine;
      state_d.mstatus_mpie = state_q.mstatus_mie;
      state_d.mstatus_mie  = 1'b0;
      state_d.mstatus_mpp  = state_q.priv;
      state_d.mepc         = trap_epc_i;  // instruction addresses are even
      state_d.mcause       = trap_cause_i;
      state_d.mtval        = trap_tval_i;
    end

    if (restore_we_i) begin
      state_d = restore_i;
    end

    // fields that do not exist read 0
    for (int k = NumHpm; k < MaxHpmCounters; k++) begin
      state_d.mhpmevent[k]   = '0;
      state_d.mhpmcounter[k] = '0;
    end
    for (int i = NumPmp; i < MaxPmpRegions; i++) begin
      state_d.pmpcfg[i]  = '0;
      state_d.pmpaddr[i] = '0;
    end
  end

  // The counter registers take V (the pending increment stays in cnt_pend_q / ir_pend_q); a
  // restore loads the restored values as they are.
  always_comb begin
    state_reg_d = state_d;
    if (!restore_we_i) begin
      state_reg_d.mcycle   = cnt_v_d[0];
      state_reg_d.minstret = ir_v_d;
      for (int k = 0; k < NumHpm; k++) begin
        state_reg_d.mhpmcounter[k] = cnt_v_d[1+k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '0;
      state_q.priv <= PrivMachine;
    end else begin
      state_q <= state_reg_d;
    end
  end

  assign state_o     = state_cur;
  assign data_priv_o = state_q.mstatus_mprv ? state_q.mstatus_mpp : state_q.priv;

`ifndef SYNTHESIS
  // The registered sums equal the counter registers plus 1, 2 (.. 4) except in the cycle after
  // a restore, and no counter counts in that cycle (the core is still held).
  logic [NumCnt1-1:0] cnt_sums_ok;
  for (genvar c = 0; c < NumCnt1; c++) begin : gen_cnt_check
    assign cnt_sums_ok[c] = !cnt_exists[c] || ((cnt_inc1_q[c] == cnt_v[c] + 64'd1) &&
                                               (cnt_inc2_q[c] == cnt_v[c] + 64'd2));
  end
  logic ir_sums_ok;
  assign ir_sums_ok = (ir_inc_q[1] == state_q.minstret + 64'd1) &&
                      (ir_inc_q[2] == state_q.minstret + 64'd2) &&
                      (ir_inc_q[3] == state_q.minstret + 64'd3) &&
                      (ir_inc_q[4] == state_q.minstret + 64'd4);
  a_counter_sums :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restore_fix_q |-> ((&cnt_sums_ok) && ir_sums_ok));
  a_no_count_after_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_fix_q |-> ((cnt_en == '0) && (ir_count == 2'd0)));
`endif

endmodule
