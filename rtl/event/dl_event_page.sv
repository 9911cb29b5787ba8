// dl_event_page: register target of page PageEvent and of the alias page's event window.
// Holds the barriers (participant masks; an arrival is a parked read), the per-core event buffers
// and masks, the park state of each core slot, and the timer (dl_event_timer); answers through
// per-requester response registers (dl_event_rsp).
// Request valid/ready, always ready: an accepted request is registered (cycle a) and executes in
// a + 1 (decode, read, write, barrier compare, park or answer). A blocking read (BAR_WAIT, or
// EV_WAIT of the requester's own buffer, from a core slot with try_only = 0) that cannot be
// answered parks: park_o[c] (a flop) is 1 from the cycle after it executes until the cycle after
// it is answered. A parked read is answered when its barrier completes or an unmasked event is
// in the buffer, else with RegRetryValue and no side effect while withdraw_i[c] or
// core_helper_i[c] is 1 (satisfaction wins a tie).
// Response valid/ready, any order across requesters: an immediate answer is ready in a + 2, a
// parked read answered in cycle r is ready in r + 2. Event lines: one-cycle pulses into every
// logical core's buffer and the host's; event_irq_o[c] = |(buffer & mask) and irq_host_o =
// |(host buffer & host mask), registered.
module dl_event_page #(
  parameter  dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter  type             req_t      = dl_pkg::dl_reg_req_t,
  parameter  type             rsp_t      = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     NumCores   = Cfg.NumCores,
  localparam int unsigned     NumSrcs    = dl_pkg::dl_reg_srcs(Cfg),
  localparam int unsigned     GroupSlots = dl_pkg::dl_group_slots(Cfg)
) (
  // clock and reset
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // register target port
  input  logic                       req_valid_i,
  output logic                       req_ready_o,
  input  req_t                       req_i,
  input  logic                       req_alias_i,
  output logic                       rsp_valid_o,
  input  logic                       rsp_ready_i,
  output rsp_t                       rsp_o,
  // blocking reads
  output logic [        NumSrcs-1:0] park_o,
  input  logic [        NumSrcs-1:0] withdraw_i,
  // group state
  input  logic [       NumCores-1:0] core_helper_i,
  // event lines from the other units (one-cycle pulses)
  input  logic [Cfg.DmaChannels-1:0] dma_event_i,
  input  logic [  Cfg.NumQueues-1:0] wq_event_i,
  input  logic [     GroupSlots-1:0] group_event_i,
  // interrupts, registered
  output logic [       NumCores-1:0] msip_o,
  output logic [       NumCores-1:0] timer_irq_o,
  output logic [       NumCores-1:0] event_irq_o,
  output logic                       irq_host_o
);

  import dl_event_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_event_page: invalid configuration");
  end
  if ((Cfg.DmaChannels > 4) || (Cfg.NumQueues > 8) || (GroupSlots > 4)
      || (Cfg.NumBarriers > MaxBarriers)) begin : gen_line_check
    $fatal(1, "dl_event_page: event-line ranges or barrier count exceeded");
  end

  localparam int unsigned NumBarriers = Cfg.NumBarriers;
  localparam int unsigned NumEvLines = dl_pkg::NumEventLines;
  localparam int unsigned SrcBits = dl_pkg::RegSrcBits;
  localparam logic [31:0] RetryValue = dl_pkg::RegRetryValue;

  typedef logic [NumCores-1:0] core_vec_t;
  typedef logic [NumEvLines-1:0] ev_vec_t;

  // ---------------------------------------------------------------------------------------------
  // Request register: every accepted request executes in the next cycle
  // ---------------------------------------------------------------------------------------------

  logic exec_q;
  req_t req_q;
  logic alias_q;

  assign req_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_req_valid
    if (!rst_ni) begin
      exec_q <= 1'b0;
    end else begin
      exec_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin : proc_req_data
    if (req_valid_i) begin
      req_q   <= req_i;
      alias_q <= req_alias_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decode of the executing request
  // ---------------------------------------------------------------------------------------------

  ev_op_e                      op;
  logic                        half_hi;  // MTIME_HI, MTIMECMP_HI
  logic      [NumBarriers-1:0] bar_sel;  // one-hot barrier of a barrier register
  core_vec_t                   core_sel;  // one-hot core of a core-block register
  logic      [    SrcBits-1:0] src;
  logic                        src_is_core;
  core_vec_t                   src_core;  // one-hot requester core slot
  logic      [           31:0] wmask;
  logic                        do_write;

  assign src         = req_q.src;
  assign src_is_core = (src < SrcBits'(NumCores));
  assign do_write    = exec_q && req_q.we;

  always_comb begin : proc_src_core
    for (int unsigned c = 0; c < NumCores; c++) begin
      src_core[c] = (src == SrcBits'(c));
    end
  end

  always_comb begin : proc_wmask
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{req_q.be[b]}};
    end
  end

  // Access rules: a write to a RO register is ignored, a read of a WO register reads 0.
  function automatic ev_op_e access (ev_op_e reg_op, logic readable, logic writable, logic we);
    if ((we && !writable) || (!we && !readable)) begin
      return EvOpIgnore;
    end
    return reg_op;
  endfunction

  always_comb begin : proc_decode
    logic [           11:2] offset;
    logic [            7:0] global_word;  // word offset of a global register
    logic [            4:0] block_word;  // word offset inside a core block
    logic [            3:0] bar_word;  // word offset inside a barrier's registers
    logic [ BarIdxBits-1:0] bar_idx;
    logic [CoreIdxBits-1:0] core_idx;
    logic                   core_ok;
    logic                   bar_ok;
    logic                   we;
    offset = req_q.offset[11:2];
    we = req_q.we;
    global_word = {offset[7:2], 2'b00};
    block_word = {offset[4:2], 2'b00};
    bar_word = {offset[3:2], 2'b00};
    bar_idx = offset[BarStrideBits+:BarIdxBits];
    op = EvOpError;
    half_hi = 1'b0;
    bar_sel = '0;
    core_sel = '0;
    core_idx = alias_q ? CoreIdxBits'(src) : offset[BlockStrideBits+:CoreIdxBits];
    core_ok   = alias_q ? (src_is_core && (offset[11:5] == '0))
                        : ((offset[11:8] == OffCoreBase[11:8]) && (32'(core_idx) < NumCores));
    // Global registers (page only).
    if (!alias_q && (offset[11:8] == 4'h0)) begin
      case (global_word)
        OffEvInfo[7:0]:       op = access (EvOpReadInfo, 1'b1, 1'b0, we);
        OffEvTrigger[7:0]:    op = access (EvOpTrigger, 1'b0, 1'b1, we);
        OffMtimeLo[7:0]:      op = EvOpMtime;
        OffMtimeHi[7:0]: begin
          op      = EvOpMtime;
          half_hi = 1'b1;
        end
        OffEvHostMask[7:0]:   op = EvOpHostMask;
        OffEvHostBuffer[7:0]: op = access (EvOpHostBuffer, 1'b1, 1'b0, we);
        OffEvHostClear[7:0]:  op = access (EvOpHostClear, 1'b0, 1'b1, we);
        default:              op = EvOpError;
      endcase
    end
    // Barriers: the same offsets on the page and in the alias window.
    bar_ok = (offset[11:8] == OffBarBase[11:8]) && (offset[7] == 1'b0)
           && (32'(bar_idx) < NumBarriers);
    if (bar_ok) begin
      for (int unsigned b = 0; b < NumBarriers; b++) begin
        bar_sel[b] = (bar_idx == BarIdxBits'(b));
      end
      case (bar_word)
        BarRegMask:    op = EvOpBarMask;
        BarRegArrived: op = access (EvOpBarArrived, 1'b1, 1'b0, we);
        BarRegWait:    op = access (EvOpBarWait, 1'b1, 1'b0, we);
        default:       op = EvOpError;
      endcase
    end
    // Core block: core_idx's on the page, the requester's own in the alias window.
    if (core_ok) begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        core_sel[c] = (core_idx == CoreIdxBits'(c));
      end
      case (block_word)
        CoreRegEvMask:     op = EvOpEvMask;
        CoreRegEvBuffer:   op = access (EvOpEvBuffer, 1'b1, 1'b0, we);
        CoreRegEvClear:    op = access (EvOpEvClear, 1'b0, 1'b1, we);
        CoreRegEvWait:     op = access (EvOpEvWait, 1'b1, 1'b0, we);
        CoreRegMsip:       op = EvOpMsip;
        CoreRegMtimecmpLo: op = EvOpMtimecmp;
        CoreRegMtimecmpHi: begin
          op      = EvOpMtimecmp;
          half_hi = 1'b1;
        end
        default:           op = EvOpError;
      endcase
    end
    if (!exec_q) begin
      op = EvOpNone;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Park state of the core slots
  // ---------------------------------------------------------------------------------------------

  core_vec_t                                parked_q;
  core_vec_t                                park_bar_q;  // 1: at a barrier, 0: in an event wait
  logic      [NumCores-1:0][BarIdxBits-1:0] park_idx_q;
  core_vec_t                                withdraw_now;

  assign withdraw_now = withdraw_i[NumCores-1:0] | core_helper_i;

  // ---------------------------------------------------------------------------------------------
  // Barriers: an arrival is a parked read; completion when every effective participant arrived
  // ---------------------------------------------------------------------------------------------

  core_vec_t [NumBarriers-1:0] bar_mask_q;
  core_vec_t [NumBarriers-1:0] eff_mask;  // helpers are not logical cores
  core_vec_t [NumBarriers-1:0] arrived;
  core_vec_t [NumBarriers-1:0] arrived_all;  // including the executing read
  logic      [NumBarriers-1:0] complete;
  logic                        bar_read;  // the executing request reads BAR_WAIT
  logic                        bar_participant;
  core_vec_t                   new_arrival;

  core_vec_t                   sel_eff_mask;  // effective mask of the addressed barrier

  assign bar_read        = (op == EvOpBarWait);
  assign bar_participant = src_is_core && ((src_core & sel_eff_mask) != '0);
  assign new_arrival     = (bar_read && bar_participant) ? src_core : '0;

  always_comb begin : proc_eff_mask
    sel_eff_mask = '0;
    for (int unsigned b = 0; b < NumBarriers; b++) begin
      eff_mask[b] = bar_mask_q[b] & ~core_helper_i;
      if (bar_sel[b]) sel_eff_mask |= eff_mask[b];
    end
  end

  always_comb begin : proc_barrier
    for (int unsigned b = 0; b < NumBarriers; b++) begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        arrived[b][c] = parked_q[c] && park_bar_q[c] && (park_idx_q[c] == BarIdxBits'(b));
      end
      arrived_all[b] = arrived[b] | (bar_sel[b] ? new_arrival : '0);
      // An empty effective mask (after a mask write) releases the arrivals that are parked.
      complete[b]    = (arrived_all[b] != '0) && ((eff_mask[b] & ~arrived_all[b]) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_bar_mask
    if (!rst_ni) begin
      bar_mask_q <= '0;
    end else if (do_write && (op == EvOpBarMask)) begin
      for (int unsigned b = 0; b < NumBarriers; b++) begin
        if (bar_sel[b]) begin
          bar_mask_q[b] <= (bar_mask_q[b] & ~wmask[NumCores-1:0])
                         | (req_q.wdata[NumCores-1:0] & wmask[NumCores-1:0]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Event buffers and masks
  // ---------------------------------------------------------------------------------------------

  ev_vec_t   [NumCores-1:0] ev_mask_q;
  ev_vec_t   [NumCores-1:0] ev_buf_q;
  ev_vec_t   [NumCores-1:0] ev_value;  // buffer AND mask
  core_vec_t                ev_ready;
  core_vec_t                event_irq_q;
  ev_vec_t                  hw_lines;
  ev_vec_t   [NumCores-1:0] pulses;
  ev_vec_t   [NumCores-1:0] consumed;
  ev_vec_t   [NumCores-1:0] cleared;
  logic                     ev_wait_read;  // the executing request reads EV_WAIT
  ev_vec_t                  ev_wait_value;  // buffer AND mask of the addressed core
  logic                     ev_wait_blocking;

  always_comb begin : proc_ev_value
    ev_wait_value = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      ev_value[c] = ev_buf_q[c] & ev_mask_q[c];
      ev_ready[c] = (ev_value[c] != '0);
      if (core_sel[c]) ev_wait_value |= ev_value[c];
    end
  end

  assign ev_wait_read = (op == EvOpEvWait);
  // Blocks only for the core waiting on its own buffer.
  assign ev_wait_blocking = src_is_core && ((core_sel & src_core) != '0) && !req_q.try_only
                         && ((withdraw_now & src_core) == '0);

  // Hardware event lines: DMA channels, queues, group slots (unit interfaces line numbers).
  always_comb begin : proc_hw_lines
    hw_lines = '0;
    hw_lines[dl_pkg::EvLineDma0+:Cfg.DmaChannels] = dma_event_i;
    hw_lines[dl_pkg::EvLineWq0+:Cfg.NumQueues] = wq_event_i;
    hw_lines[dl_pkg::EvLineGroup0+:GroupSlots] = group_event_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Resolution of parked reads, and the decision for the executing request
  // ---------------------------------------------------------------------------------------------

  core_vec_t                      release_bar;  // parked at a barrier that completes
  core_vec_t                      satisfy_ev;  // parked in an event wait with an unmasked event
  core_vec_t                      resolve;
  logic      [NumCores-1:0][31:0] late_rdata;
  core_vec_t                      park_new;
  logic                           now_valid;
  logic      [        31:0]       now_rdata;
  logic                           now_err;
  logic      [        31:0]       read_data;

  always_comb begin : proc_resolve
    for (int unsigned c = 0; c < NumCores; c++) begin
      release_bar[c] = 1'b0;
      for (int unsigned b = 0; b < NumBarriers; b++) begin
        if (arrived[b][c] && complete[b]) release_bar[c] = 1'b1;
      end
      // An EV_WAIT of this buffer from another requester executes first; this one waits a cycle.
      satisfy_ev[c]  = parked_q[c] && !park_bar_q[c] && ev_ready[c]
                    && !(ev_wait_read && core_sel[c]);
      resolve[c] = release_bar[c] || satisfy_ev[c] || (parked_q[c] && withdraw_now[c]);
      if (release_bar[c]) begin
        late_rdata[c] = '0;
      end else if (satisfy_ev[c]) begin
        late_rdata[c] = ev_value[c];
      end else begin
        late_rdata[c] = RetryValue;
      end
    end
  end

  // Immediate answer of the executing request, or park.
  always_comb begin : proc_execute
    park_new  = '0;
    now_valid = exec_q;
    now_rdata = req_q.we ? '0 : read_data;
    now_err   = (op == EvOpError);
    if (bar_read) begin
      if (!src_is_core) begin
        now_rdata = RetryValue;
      end else if (!bar_participant) begin
        now_rdata = '0;
        now_err   = 1'b1;
      end else if (|(complete & bar_sel)) begin
        now_rdata = '0;
      end else if (!req_q.try_only && ((withdraw_now & src_core) == '0)) begin
        park_new  = src_core;
        now_valid = 1'b0;
      end else begin
        now_rdata = RetryValue;
      end
    end
    if (ev_wait_read) begin
      if (ev_wait_value != '0) begin
        now_rdata = ev_wait_value;
      end else if (ev_wait_blocking) begin
        park_new  = src_core;
        now_valid = 1'b0;
      end else begin
        now_rdata = RetryValue;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_park
    if (!rst_ni) begin
      parked_q   <= '0;
      park_bar_q <= '0;
      park_idx_q <= '0;
    end else begin
      parked_q <= (parked_q & ~resolve) | park_new;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (park_new[c]) begin
          park_bar_q[c] <= bar_read;
          park_idx_q[c] <= req_q.offset[BarStrideBits+:BarIdxBits];
        end
      end
    end
  end

  assign park_o = NumSrcs'(parked_q);

  // ---------------------------------------------------------------------------------------------
  // Event buffer updates: pulses in, consumption by waits, clears
  // ---------------------------------------------------------------------------------------------

  ev_vec_t sw_lines;
  logic    sw_trigger;

  assign sw_trigger = do_write && (op == EvOpTrigger);

  always_comb begin : proc_sw_lines
    sw_lines = '0;
    sw_lines[dl_event_pkg::SwEventLines-1:0] =
      req_q.wdata[TrigLinesLsb+:SwEventLines] & wmask[TrigLinesLsb+:SwEventLines];
  end

  always_comb begin : proc_ev_next
    for (int unsigned c = 0; c < NumCores; c++) begin
      pulses[c] = hw_lines;
      if (sw_trigger && req_q.wdata[TrigCoresLsb+c] && wmask[TrigCoresLsb+c]) begin
        pulses[c] |= sw_lines;
      end
      consumed[c] = satisfy_ev[c] ? ev_value[c] : '0;
      if (ev_wait_read && core_sel[c]) begin
        consumed[c] |= ev_value[c];
      end
      cleared[c] = (do_write && (op == EvOpEvClear) && core_sel[c]) ? (req_q.wdata & wmask) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ev_state
    if (!rst_ni) begin
      ev_buf_q    <= '0;
      ev_mask_q   <= '0;
      event_irq_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        ev_buf_q[c]    <= (ev_buf_q[c] & ~consumed[c] & ~cleared[c]) | pulses[c];
        event_irq_q[c] <= ev_ready[c];
        if (do_write && (op == EvOpEvMask) && core_sel[c]) begin
          ev_mask_q[c] <= (ev_mask_q[c] & ~wmask) | (req_q.wdata & wmask);
        end
      end
    end
  end

  assign event_irq_o = event_irq_q;

  // Host event buffer: the same hardware lines, the software lines of a trigger with the host
  // bit; cleared only by EV_HOST_CLEAR (the host has no blocking wait).
  ev_vec_t host_mask_q;
  ev_vec_t host_buf_q;
  ev_vec_t host_pulses;
  ev_vec_t host_cleared;
  logic    host_irq_q;

  always_comb begin : proc_host_next
    host_pulses = hw_lines;
    if (sw_trigger && req_q.wdata[TrigHostBit] && wmask[TrigHostBit]) begin
      host_pulses |= sw_lines;
    end
    host_cleared = (do_write && (op == EvOpHostClear)) ? (req_q.wdata & wmask) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_host_state
    if (!rst_ni) begin
      host_mask_q <= '0;
      host_buf_q  <= '0;
      host_irq_q  <= 1'b0;
    end else begin
      host_buf_q <= (host_buf_q & ~host_cleared) | host_pulses;
      host_irq_q <= ((host_buf_q & host_mask_q) != '0);
      if (do_write && (op == EvOpHostMask)) begin
        host_mask_q <= (host_mask_q & ~wmask) | (req_q.wdata & wmask);
      end
    end
  end

  assign irq_host_o = host_irq_q;

  // ---------------------------------------------------------------------------------------------
  // Timer and software interrupts
  // ---------------------------------------------------------------------------------------------

  logic      [         1:0]       mtime_we;
  logic      [NumCores-1:0][ 1:0] mtimecmp_we;
  core_vec_t                      msip_we;
  logic      [        63:0]       mtime;
  logic      [NumCores-1:0][63:0] mtimecmp;
  core_vec_t                      msip;

  always_comb begin : proc_timer_we
    mtime_we = '0;
    if (do_write && (op == EvOpMtime)) begin
      mtime_we[half_hi] = 1'b1;
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      mtimecmp_we[c] = '0;
      if (do_write && (op == EvOpMtimecmp) && core_sel[c]) begin
        mtimecmp_we[c][half_hi] = 1'b1;
      end
      msip_we[c] = do_write && (op == EvOpMsip) && core_sel[c];
    end
  end

  dl_event_timer #(
    .Cfg(Cfg)
  ) u_timer (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mtime_we_i   (mtime_we),
    .mtimecmp_we_i(mtimecmp_we),
    .msip_we_i    (msip_we),
    .wdata_i      (req_q.wdata),
    .wmask_i      (wmask),
    .mtime_o      (mtime),
    .mtimecmp_o   (mtimecmp),
    .msip_o       (msip),
    .timer_irq_o  (timer_irq_o)
  );

  assign msip_o = msip;

  // ---------------------------------------------------------------------------------------------
  // Read data of the non-blocking registers
  // ---------------------------------------------------------------------------------------------

  always_comb begin : proc_read
    read_data = '0;
    case (op)
      EvOpReadInfo:   read_data = {16'h0, 8'(NumEvLines), 4'(NumBarriers), 4'(NumCores)};
      EvOpMtime:      read_data = half_hi ? mtime[63:32] : mtime[31:0];
      EvOpHostMask:   read_data = host_mask_q;
      EvOpHostBuffer: read_data = host_buf_q;
      EvOpBarMask, EvOpBarArrived: begin
        for (int unsigned b = 0; b < NumBarriers; b++) begin
          if (bar_sel[b]) begin
            read_data |= 32'((op == EvOpBarMask) ? bar_mask_q[b] : arrived[b]);
          end
        end
      end
      EvOpEvMask, EvOpEvBuffer, EvOpMsip, EvOpMtimecmp: begin
        for (int unsigned c = 0; c < NumCores; c++) begin
          if (core_sel[c]) begin
            case (op)
              EvOpEvMask:   read_data |= ev_mask_q[c];
              EvOpEvBuffer: read_data |= ev_buf_q[c];
              EvOpMsip:     read_data |= 32'(msip[c]);
              default:      read_data |= half_hi ? mtimecmp[c][63:32] : mtimecmp[c][31:0];
            endcase
          end
        end
      end
      default:        read_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Response registers
  // ---------------------------------------------------------------------------------------------

  logic [NumSrcs-1:0] rsp_busy;
  logic [NumSrcs-1:0] src_onehot;

  always_comb begin : proc_src_onehot
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      src_onehot[s] = (src == SrcBits'(s));
    end
  end

  dl_event_rsp #(
    .Cfg  (Cfg),
    .rsp_t(rsp_t)
  ) u_rsp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .now_valid_i (now_valid),
    .now_src_i   (src),
    .now_rdata_i (now_rdata),
    .now_err_i   (now_err),
    .late_valid_i(resolve),
    .late_rdata_i(late_rdata),
    .busy_o      (rsp_busy),
    .rsp_valid_o (rsp_valid_o),
    .rsp_ready_i (rsp_ready_i),
    .rsp_o       (rsp_o)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Only the core-slot bits of withdraw matter (other requesters never park); byte offsets
  // inside a word select nothing.
  logic unused_bits;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_bits = ^{withdraw_i, req_q.offset[1:0]};

`ifndef SYNTHESIS
  // The requester of an executing request has no response waiting and no parked read.
  logic src_parked;
  assign src_parked = src_is_core && ((parked_q & src_core) != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   exec_q |-> ((rsp_busy & src_onehot) == '0) && !src_parked)
  else $error("dl_event_page: request from a requester with an access outstanding");
  // The decoded selects are one-hot or empty; a request parks at most one core slot.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    bar_sel
  ) && $onehot0(
    core_sel
  ) && $onehot0(
    park_new
  ))
  else $error("dl_event_page: barrier, core or park select not one-hot");
  // A read parks only a core slot that is not parked, and a resolved read leaves the park state.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (park_new & parked_q) == '0)
  else $error("dl_event_page: second parked read of one core slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (resolve & ~parked_q) == '0)
  else $error("dl_event_page: answer for a read that is not parked");
  // park_o is 0 in a cycle where the requester's response is ready to leave.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (park_o & rsp_busy) == '0)
  else $error("dl_event_page: parked requester with a response waiting");
  // Arrivals are core slots parked at an existing barrier.
  for (genvar c = 0; c < NumCores; c++) begin : gen_park_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     parked_q[c] && park_bar_q[c] |-> (32'(park_idx_q[c]) < NumBarriers))
    else $error("dl_event_page: core %0d parked at a barrier that does not exist", c);
  end
  // Reserved event lines are never set.
  for (genvar c = 0; c < NumCores; c++) begin : gen_ev_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) ev_buf_q[c][31] == 1'b0)
    else $error("dl_event_page: reserved event line set in core %0d's buffer", c);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_buf_q[31] == 1'b0)
  else $error("dl_event_page: reserved event line set in the host's buffer");
`endif

endmodule
