// dl_l0: private direct-mapped L0 instruction cache of one core slot, 32-byte lines.
// Fetch port: valid/ready request, one 64-bit block per cycle on a hit, answered in the cycle
// after acceptance; responses in order; kill discards the unanswered request. Misses go to the
// L1 as line requests (valid/ready) with a tag; the L1 answers with LineBeats beats (no ready).
// Two line buffers collect refills; the waiting fetch is answered in the cycle the beat with its
// block arrives (critical block first, forwarded from the L1). A complete, error-free line is
// then written into the one-port data RAM a block at a time in cycles without a fetch read.
// Next-line prefetch on a demand miss and on the first hit to a prefetched line; a demand takes
// over a line buffer whose prefetch is still waiting, and replaces a request (prefetch or killed
// demand) that the L1 has not taken yet, so a prefetch never delays a demand or a redirect.
// flush_i / inval_i clear every valid bit and mark every refill in flight dead.
// Specification: the instruction-cache document.
module dl_l0 #(
  parameter dl_pkg::dl_cfg_t Cfg         = dl_pkg::DlCfgFlowOffload,
  parameter type             fetch_req_t = dl_pkg::dl_fetch_req_t,
  parameter type             fetch_rsp_t = dl_pkg::dl_fetch_rsp_t,
  parameter type             l1_req_t    = dl_icache_pkg::dl_l1_req_t,
  parameter type             l1_rsp_t    = dl_icache_pkg::dl_l1_rsp_t
) (
  // clock and reset
  input  logic       clk_i,
  input  logic       rst_ni,
  // core fetch port
  input  logic       fetch_req_valid_i,
  input  fetch_req_t fetch_req_i,
  output logic       fetch_req_ready_o,
  input  logic       fetch_kill_i,
  output logic       fetch_rsp_valid_o,
  output fetch_rsp_t fetch_rsp_o,
  // invalidate: the core's fence.i and the cluster's invalidate
  input  logic       flush_i,
  input  logic       inval_i,
  // L1 port
  output logic       l1_req_valid_o,
  output l1_req_t    l1_req_o,
  input  logic       l1_req_ready_i,
  input  logic       l1_rsp_valid_i,
  input  l1_rsp_t    l1_rsp_i,
  // performance events, one-cycle pulses
  output logic       perf_fetch_o,
  output logic       perf_miss_o,
  output logic       perf_prefetch_o,
  output logic       perf_stall_o
);

  import dl_icache_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_l0: invalid configuration");
  end

  localparam int unsigned Lines = dl_pkg::dl_l0_lines(Cfg);
  localparam int unsigned IdxBits = $clog2(Lines);
  localparam int unsigned TagBits = 32 - LineOffBits - IdxBits;
  localparam int unsigned LineBeats = dl_pkg::dl_line_beats(Cfg);
  localparam int unsigned BeatBlocks = Cfg.MstDataBits / BlockBits;
  localparam int unsigned RamWords = Lines * LineBlocks;
  localparam int unsigned RamAddrBits = $clog2(RamWords);
  localparam int unsigned NumLfb = 2;
  localparam int unsigned NumTags = 2 ** L0TagBits;
  localparam int unsigned BeatCntBits = BeatIdxBits + 1;

  if (LineBeats * BeatBlocks != LineBlocks) begin : gen_beat_check
    $fatal(1, "dl_l0: a line must be LineBlocks blocks of the master beat");
  end

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [IdxBits-1:0] idx_t;
  // A line address: {tag, index}.
  typedef struct packed {
    tag_t tag;
    idx_t idx;
  } line_t;
  typedef logic [BlockBits-1:0] block_t;
  typedef logic [L0TagBits-1:0] rtag_t;

  // Line buffer states.
  typedef enum logic [1:0] {
    LfbFree  = 2'd0,  // unused
    LfbFill  = 2'd1,  // bound to a request tag, collecting beats
    LfbWrite = 2'd2,  // complete and error free, being written into the data RAM
    LfbHold  = 2'd3   // complete with an error beat: serves fetches, never written
  } lfb_state_e;

  // Request tag states.
  typedef enum logic [1:0] {
    TagFree = 2'd0,
    TagLive = 2'd1,  // in flight, issued after the last invalidate
    TagDead = 2'd2   // in flight, issued before an invalidate: its beats are dropped
  } tag_state_e;


  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  // tag array (flops)
  logic [Lines-1:0] valid_q;
  logic [Lines-1:0] valid_d;
  tag_t [Lines-1:0] tag_q;
  logic [Lines-1:0] pf_q;  // line came by prefetch and was not yet hit
  logic [Lines-1:0] pf_d;

  // lookup stage: the oldest accepted, unanswered fetch
  logic lk_valid_q;
  logic [31:3] lk_addr_q;
  logic lk_rd_q;  // the RAM was read for it in the previous cycle

  // line buffers
  lfb_state_e [NumLfb-1:0] lfb_state_q;
  lfb_state_e [NumLfb-1:0] lfb_state_d;
  line_t [NumLfb-1:0] lfb_line_q;
  rtag_t [NumLfb-1:0] lfb_tag_q;
  logic [NumLfb-1:0] lfb_pf_q;
  logic [NumLfb-1:0][LineBlocks-1:0] lfb_present_q;
  logic [NumLfb-1:0][LineBlocks-1:0] lfb_err_q;
  block_t [NumLfb-1:0][LineBlocks-1:0] lfb_data_q;
  logic [BlockIdxBits-1:0] wr_cnt_q;  // next block of the line buffer being written
  logic wr_sel_q;  // line buffer of the write in progress

  // request tags
  tag_state_e [NumTags-1:0] rtag_state_q;
  tag_state_e [NumTags-1:0] rtag_state_d;
  line_t [NumTags-1:0] rtag_line_q;
  logic [NumTags-1:0][BeatCntBits-1:0] rtag_beats_q;

  // L1 request register
  logic req_valid_q;
  l1_req_t req_q;

  // pending prefetch
  logic pf_pend_q;
  line_t pf_line_q;

  // ---------------------------------------------------------------------------------------------
  // Lookup stage
  // ---------------------------------------------------------------------------------------------

  line_t lk_line;
  idx_t lk_idx;
  logic [BlockIdxBits-1:0] lk_blk;
  logic lk_tag_hit;
  logic [NumLfb-1:0] lk_lfb_match;
  logic [NumLfb-1:0] lk_lfb_ready;
  logic lk_from_lfb;
  logic lk_from_bus;  // the block arrives on the L1 response in this cycle
  logic lk_from_ram;
  block_t bus_block;
  logic [NumLfb-1:0] lfb_beat;  // the response beat is for this line buffer
  logic lk_answer;
  logic lk_reread;
  logic lk_miss;
  logic lfb_sel;  // line buffer that answers the lookup
  logic [NumLfb-1:0] lfb_touch;  // a prefetched line buffer is hit for the first time
  logic ram_touch;  // a prefetched RAM line is hit for the first time

  logic kill;
  logic inval;

  assign kill = fetch_kill_i;
  assign inval = flush_i || inval_i;

  assign lk_line = line_t'(lk_addr_q[31:LineOffBits]);
  assign lk_idx = lk_line.idx;
  assign lk_blk = lk_addr_q[LineOffBits-1:3];

  assign lk_tag_hit = valid_q[lk_idx] && (tag_q[lk_idx] == lk_line.tag);

  always_comb begin : lookup_lfb_match
    for (int unsigned k = 0; k < NumLfb; k++) begin
      lk_lfb_match[k] = (lfb_state_q[k] != LfbFree) && (lfb_line_q[k] == lk_line);
      lk_lfb_ready[k] = lk_lfb_match[k] && lfb_present_q[k][lk_blk];
    end
  end

  // At most one line buffer holds a given line, so the match is one-hot or zero.
  assign lfb_sel = lk_lfb_ready[1];
  assign lk_from_lfb = lk_valid_q && (|lk_lfb_ready);
  assign lk_from_ram = lk_valid_q && !(|lk_lfb_match) && lk_tag_hit && lk_rd_q;
  // Critical-block forwarding: the beat that brings the waiting block answers in its cycle.
  assign lk_from_bus = lk_valid_q && !(|lk_lfb_ready) && (|(lk_lfb_match & lfb_beat)) &&
                       (l1_rsp_i.beat == BeatIdxBits'(lk_blk >> $clog2(
    BeatBlocks
  )));
  // The upper block of a 128-bit beat; a 64-bit beat carries one block.
  assign bus_block = ((BeatBlocks > 1) && lk_blk[0]) ? l1_rsp_i.data[2*BlockBits-1:BlockBits] :
                                                       l1_rsp_i.data[BlockBits-1:0];
  assign lk_answer = !kill && (lk_from_lfb || lk_from_bus || lk_from_ram);
  // A tag hit whose RAM data is not this cycle's read is read again.
  assign lk_reread = lk_valid_q && !kill && !(|lk_lfb_match) && lk_tag_hit && !lk_rd_q;
  assign lk_miss = lk_valid_q && !kill && !(|lk_lfb_match) && !lk_tag_hit;

  always_comb begin : lookup_touch
    lfb_touch = '0;
    for (int unsigned k = 0; k < NumLfb; k++) begin
      lfb_touch[k] = lk_answer && lk_lfb_match[k] && !lk_from_ram && lfb_pf_q[k];
    end
    ram_touch = lk_answer && lk_from_ram && pf_q[lk_idx];
  end

  // ---------------------------------------------------------------------------------------------
  // Fetch port
  // ---------------------------------------------------------------------------------------------

  logic         fetch_accept;
  line_t        req_line;  // line of the presented request
  logic         req_in_lfb;  // the new request's line is in a line buffer: no RAM read
  logic         ram_rd;  // data RAM read this cycle
  logic  [63:0] ram_rdata;

  assign req_line          = line_t'(fetch_req_i.addr[31:LineOffBits]);
  assign fetch_req_ready_o = kill || !lk_valid_q || lk_answer;
  assign fetch_accept      = fetch_req_valid_i && fetch_req_ready_o;

  always_comb begin : request_in_lfb
    req_in_lfb = 1'b0;
    for (int unsigned k = 0; k < NumLfb; k++) begin
      req_in_lfb |= (lfb_state_q[k] != LfbFree) && (lfb_line_q[k] == req_line);
    end
  end

  assign fetch_rsp_valid_o = lk_answer;
  assign fetch_rsp_o.data  = lk_from_lfb ? lfb_data_q[lfb_sel][lk_blk] :
                             lk_from_bus ? bus_block : ram_rdata;
  assign fetch_rsp_o.err = lk_from_lfb ? lfb_err_q[lfb_sel][lk_blk] : lk_from_bus && l1_rsp_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin : lookup_regs
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      lk_rd_q    <= 1'b0;
    end else begin
      if (fetch_accept) begin
        lk_valid_q <= 1'b1;
      end else if (kill || lk_answer) begin
        lk_valid_q <= 1'b0;
      end
      lk_rd_q <= ram_rd;
    end
  end

  // Loaded whenever the port is ready, valid or not: without a request the lookup stage is
  // empty in the next cycle and the address is not used, so the late request valid (it can
  // depend on the hold of the redundancy unit) does not reach the address flops' enable.
  always_ff @(posedge clk_i) begin : lookup_addr
    if (fetch_req_ready_o) begin
      lk_addr_q <= fetch_req_i.addr[31:3];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Data RAM: fetch reads first, line buffer writes in the other cycles
  // ---------------------------------------------------------------------------------------------

  logic                   wr_active;  // some line buffer is in LfbWrite
  logic                   wr_sel;  // the line buffer being written
  logic                   ram_wr;
  logic                   wr_last;
  logic [RamAddrBits-1:0] ram_addr;
  idx_t                   wr_idx;

  // One line buffer is written at a time: once started (wr_cnt_q != 0) it keeps the port.
  always_comb begin : writer_select
    wr_active = (lfb_state_q[0] == LfbWrite) || (lfb_state_q[1] == LfbWrite);
    if ((lfb_state_q[1] == LfbWrite) && ((lfb_state_q[0] != LfbWrite) ||
                                         ((wr_cnt_q != '0) && wr_sel_q))) begin
      wr_sel = 1'b1;
    end else begin
      wr_sel = 1'b0;
    end
  end

  assign ram_rd  = (fetch_accept && !req_in_lfb) || lk_reread;
  assign ram_wr  = !ram_rd && wr_active && !inval;
  assign wr_last = ram_wr && (wr_cnt_q == BlockIdxBits'(LineBlocks - 1));
  assign wr_idx  = lfb_line_q[wr_sel].idx;

  always_comb begin : ram_address
    if (ram_wr) begin
      ram_addr = {wr_idx, wr_cnt_q};
    end else if (fetch_accept) begin
      ram_addr = {req_line.idx, fetch_req_i.addr[LineOffBits-1:3]};
    end else begin
      ram_addr = {lk_idx, lk_blk};
    end
  end

  dl_ram_1p #(
    .Words(RamWords),
    .Width(BlockBits)
  ) u_data (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_rd || ram_wr),
    .we_i   (ram_wr),
    .addr_i (ram_addr),
    .wdata_i(lfb_data_q[wr_sel][wr_cnt_q]),
    .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : writer_regs
    if (!rst_ni) begin
      wr_cnt_q <= '0;
      wr_sel_q <= 1'b0;
    end else begin
      if (inval) begin
        wr_cnt_q <= '0;
      end else if (ram_wr) begin
        wr_cnt_q <= wr_cnt_q + 1'b1;
        wr_sel_q <= wr_sel;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tag array: the first block written clears the index, the last one sets it
  // ---------------------------------------------------------------------------------------------

  always_comb begin : valid_next
    valid_d = valid_q;
    pf_d    = pf_q;
    if (ram_touch) begin
      pf_d[lk_idx] = 1'b0;
    end
    if (ram_wr && (wr_cnt_q == '0)) begin
      valid_d[wr_idx] = 1'b0;
    end
    if (wr_last) begin
      valid_d[wr_idx] = 1'b1;
      pf_d[wr_idx]    = lfb_pf_q[wr_sel];
    end
    if (inval) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : valid_regs
    if (!rst_ni) begin
      valid_q <= '0;
      pf_q    <= '0;
    end else begin
      valid_q <= valid_d;
      pf_q    <= pf_d;
    end
  end

  // The tag is written in every cycle of a line buffer's write after its first block, when the
  // index's valid bit is already clear (it is set again by the last block), so its enable
  // comes from registers only: the RAM write of this cycle, which yields to the fetch read and
  // so follows the late fetch request, does not reach the tag flops.
  logic tag_we;
  assign tag_we = wr_active && (wr_cnt_q != '0);

  always_ff @(posedge clk_i) begin : tag_regs
    if (tag_we) begin
      tag_q[wr_idx] <= lfb_line_q[wr_sel].tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request tags
  // ---------------------------------------------------------------------------------------------

  rtag_t               free_tag;
  logic                free_tag_ok;
  logic                rsp_live;  // the beat's tag is live
  logic  [NumTags-1:0] orphan;  // live tag bound to no line buffer
  logic                adopt_ok;  // an orphan for the missing line that has received nothing
  logic                adopt_wait;  // an orphan for the missing line that is part way through
  rtag_t               adopt_tag;

  always_comb begin : tag_search
    free_tag    = '0;
    free_tag_ok = 1'b0;
    for (int k = NumTags - 1; k >= 0; k--) begin
      if (rtag_state_q[k] == TagFree) begin
        free_tag    = rtag_t'(k);
        free_tag_ok = 1'b1;
      end
    end
  end

  always_comb begin : orphan_search
    adopt_ok   = 1'b0;
    adopt_wait = 1'b0;
    adopt_tag  = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      orphan[t] = rtag_state_q[t] == TagLive;
      for (int unsigned k = 0; k < NumLfb; k++) begin
        if ((lfb_state_q[k] == LfbFill) && (lfb_tag_q[k] == rtag_t'(t))) begin
          orphan[t] = 1'b0;
        end
      end
      // An orphan can be adopted only before its first beat, and not in the cycle of one.
      if (orphan[t] && (rtag_line_q[t] == lk_line)) begin
        if ((rtag_beats_q[t] == '0) && !(l1_rsp_valid_i && (l1_rsp_i.tag == rtag_t'(t)))) begin
          adopt_ok  = 1'b1;
          adopt_tag = rtag_t'(t);
        end else begin
          adopt_wait = 1'b1;
        end
      end
    end
  end

  // Per request tag, from registers: live, and the next beat is the line's last. The response's
  // tag (it comes from the master port's R crossing, late) then meets them through its decode
  // and one AND-OR, instead of selecting a state and a count and comparing them.
  logic [NumTags-1:0] rsp_tag_hit;  // decode of the response's tag
  logic [NumTags-1:0] tag_live;
  logic [NumTags-1:0] tag_last_beat;

  always_comb begin : response_tag
    for (int unsigned t = 0; t < NumTags; t++) begin
      rsp_tag_hit[t]   = l1_rsp_valid_i && (l1_rsp_i.tag == rtag_t'(t));
      tag_live[t]      = rtag_state_q[t] == TagLive;
      tag_last_beat[t] = rtag_beats_q[t] == BeatCntBits'(LineBeats - 1);
    end
  end

  assign rsp_live = |(rsp_tag_hit & tag_live);

  // ---------------------------------------------------------------------------------------------
  // Miss handling and prefetch issue
  // ---------------------------------------------------------------------------------------------

  logic  alloc_ok;  // a line buffer can be taken for a new line
  logic  alloc_sel;
  logic  demand_adopt;  // the miss binds a line buffer to an orphan tag
  logic  demand_issue;  // the miss sends a request
  logic  demand_alloc;
  logic  req_withdraw;  // the demand replaces a request that the L1 has not taken
  logic  pf_alloc_ok;  // a free or held line buffer for a prefetch
  logic  pf_alloc_sel;
  logic  pf_present;  // the prefetch line is already in the L0 or in flight
  logic  pf_issue;
  logic  pf_drop;
  line_t pf_next;  // line after the lookup's line
  logic  pf_trigger;

  // Victim for a demand: a free buffer, else a held one, else one waiting for data.
  always_comb begin : demand_victim
    alloc_ok = 1'b1;
    if (lfb_state_q[0] == LfbFree) begin
      alloc_sel = 1'b0;
    end else if (lfb_state_q[1] == LfbFree) begin
      alloc_sel = 1'b1;
    end else if (lfb_state_q[0] == LfbHold) begin
      alloc_sel = 1'b0;
    end else if (lfb_state_q[1] == LfbHold) begin
      alloc_sel = 1'b1;
    end else if (lfb_state_q[0] == LfbFill) begin
      alloc_sel = 1'b0;
    end else if (lfb_state_q[1] == LfbFill) begin
      alloc_sel = 1'b1;
    end else begin
      alloc_sel = 1'b0;
      alloc_ok  = 1'b0;  // both being written: at most four cycles
    end
  end

  assign demand_adopt = lk_miss && !inval && alloc_ok && adopt_ok;
  // A demand does not wait for the request register: a request that the L1 has not taken
  // when the demand is issued is withdrawn. It is a prefetch or a killed demand, never the
  // request of the fetch in the lookup stage (that one is bound to a line buffer or adopted).
  assign demand_issue = lk_miss && !inval && alloc_ok && !adopt_ok && !adopt_wait && free_tag_ok;
  assign demand_alloc = demand_adopt || demand_issue;
  assign req_withdraw = demand_issue && req_valid_q && !l1_req_ready_i;

  always_comb begin : prefetch_victim
    pf_alloc_ok = 1'b1;
    if (lfb_state_q[0] == LfbFree) begin
      pf_alloc_sel = 1'b0;
    end else if (lfb_state_q[1] == LfbFree) begin
      pf_alloc_sel = 1'b1;
    end else if (lfb_state_q[0] == LfbHold) begin
      pf_alloc_sel = 1'b0;
    end else if (lfb_state_q[1] == LfbHold) begin
      pf_alloc_sel = 1'b1;
    end else begin
      pf_alloc_sel = 1'b0;
      pf_alloc_ok  = 1'b0;
    end
  end

  always_comb begin : prefetch_present
    pf_present = valid_q[pf_line_q.idx] && (tag_q[pf_line_q.idx] == pf_line_q.tag);
    for (int unsigned k = 0; k < NumLfb; k++) begin
      pf_present |= (lfb_state_q[k] != LfbFree) && (lfb_line_q[k] == pf_line_q);
    end
    for (int unsigned t = 0; t < NumTags; t++) begin
      pf_present |= (rtag_state_q[t] == TagLive) && (rtag_line_q[t] == pf_line_q);
    end
  end

  assign pf_drop = pf_pend_q && pf_present;
  assign pf_issue = pf_pend_q && !pf_present && !inval && !lk_miss && !req_valid_q &&
                    pf_alloc_ok && free_tag_ok;

  assign pf_next = line_t'(lk_line + 1'b1);
  // Trigger on a demand miss and on the first hit to a prefetched line; stay in the fabric
  // region (address bit 31 set, and no wrap-around past the top of the address space).
  assign pf_trigger = (demand_issue || (|lfb_touch) || ram_touch) && pf_next.tag[TagBits-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin : prefetch_regs
    if (!rst_ni) begin
      pf_pend_q <= 1'b0;
    end else begin
      if (inval) begin
        pf_pend_q <= 1'b0;
      end else if (pf_trigger) begin
        pf_pend_q <= 1'b1;
      end else if (pf_issue || pf_drop) begin
        pf_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : prefetch_line
    if (pf_trigger) begin
      pf_line_q <= pf_next;
    end
  end

  // L1 request register: stable until accepted, unless a demand replaces it.
  always_ff @(posedge clk_i or negedge rst_ni) begin : request_regs
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      if (demand_issue || pf_issue) begin
        req_valid_q <= 1'b1;
      end else if (l1_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : request_payload
    if (demand_issue) begin
      req_q.addr     <= {lk_addr_q, 3'b000};
      req_q.tag      <= free_tag;
      req_q.prefetch <= 1'b0;
    end else if (pf_issue) begin
      req_q.addr     <= {pf_line_q, {LineOffBits{1'b0}}};
      req_q.tag      <= free_tag;
      req_q.prefetch <= 1'b1;
    end
  end

  assign l1_req_valid_o = req_valid_q;
  assign l1_req_o       = req_q;

  // ---------------------------------------------------------------------------------------------
  // Request tag state
  // ---------------------------------------------------------------------------------------------

  always_comb begin : tag_next
    rtag_state_d = rtag_state_q;
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (rsp_tag_hit[t] && tag_last_beat[t]) begin
        rtag_state_d[t] = TagFree;
      end
    end
    // A request still in the request register at an invalidate reaches the L1 after the L1's
    // own invalidate (same cycle), so its answer is fresh: it stays live.
    if (inval) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if ((rtag_state_d[t] == TagLive) && !(req_valid_q && (req_q.tag == rtag_t'(t)))) begin
          rtag_state_d[t] = TagDead;
        end
      end
    end
    // A request sent in an invalidate cycle is not possible: issue is blocked by inval.
    // The withdrawn request was never seen by the L1: its tag is free again.
    if (req_withdraw) begin
      rtag_state_d[req_q.tag] = TagFree;
    end
    if (demand_issue || pf_issue) begin
      rtag_state_d[free_tag] = TagLive;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : tag_state_regs
    if (!rst_ni) begin
      rtag_state_q <= {NumTags{TagFree}};
      rtag_beats_q <= '0;
    end else begin
      rtag_state_q <= rtag_state_d;
      if (demand_issue || pf_issue) begin
        rtag_beats_q[free_tag] <= '0;
      end
      if (l1_rsp_valid_i) begin
        rtag_beats_q[l1_rsp_i.tag] <= rtag_beats_q[l1_rsp_i.tag] + 1'b1;
      end
    end
  end

  // The free tag's line is loaded in every cycle one is free: a free tag's line is not used,
  // and a tag issued in this cycle is the free one, so the enable comes from registers only.
  // The line is the lookup's for a demand, else the prefetch's (a prefetch is not issued in a
  // cycle with a miss); the late kill and L1 response reach only this select.
  always_ff @(posedge clk_i) begin : tag_line_regs
    if (free_tag_ok) begin
      rtag_line_q[free_tag] <= lk_miss ? lk_line : pf_line_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------------------------

  logic [NumLfb-1:0][LineBlocks-1:0] beat_blocks;  // blocks the beat carries
  logic [NumLfb-1:0][LineBlocks-1:0] present_d;
  logic [NumLfb-1:0][LineBlocks-1:0] err_d;
  logic [NumLfb-1:0]                 take_demand;
  logic [NumLfb-1:0]                 take_pf;
  // From registers, per line buffer: filling and bound to live tag t; the line is complete once
  // beat i arrives (every other block present).
  logic [NumLfb-1:0][   NumTags-1:0] lfb_wait_tag;
  logic [NumLfb-1:0][ LineBeats-1:0] lfb_done_if_beat;
  logic [NumLfb-1:0]                 lfb_done;  // the line is complete at this edge
  logic [NumLfb-1:0]                 lfb_bad;  // and has an error beat

  always_comb begin : lfb_next
    lfb_state_d = lfb_state_q;
    for (int unsigned k = 0; k < NumLfb; k++) begin
      take_demand[k] = demand_alloc && (alloc_sel == k[0]);
      take_pf[k]     = pf_issue && (pf_alloc_sel == k[0]);
      for (int unsigned t = 0; t < NumTags; t++) begin
        lfb_wait_tag[k][t] = (lfb_state_q[k] == LfbFill) && (lfb_tag_q[k] == rtag_t'(t))
                             && tag_live[t];
      end
      for (int unsigned i = 0; i < LineBeats; i++) begin
        lfb_done_if_beat[k][i] = 1'b1;
        for (int unsigned b = 0; b < LineBlocks; b++) begin
          if ((b / BeatBlocks) != i) begin
            lfb_done_if_beat[k][i] &= lfb_present_q[k][b];
          end
        end
      end
      // The response's tag meets the registered flags in one AND-OR (the late path).
      lfb_beat[k] = |(rsp_tag_hit & lfb_wait_tag[k]);
      for (int unsigned b = 0; b < LineBlocks; b++) begin
        beat_blocks[k][b] = lfb_beat[k] && ((b / BeatBlocks) == int'(l1_rsp_i.beat));
      end
      present_d[k] = lfb_present_q[k] | beat_blocks[k];
      err_d[k]     = lfb_err_q[k] | (beat_blocks[k] & {LineBlocks{l1_rsp_i.err}});
      // A filling buffer is complete once every block is present, after this cycle's beat.
      lfb_done[k]  = &lfb_present_q[k];
      for (int unsigned i = 0; i < LineBeats; i++) begin
        lfb_done[k] |= lfb_beat[k] && (l1_rsp_i.beat == BeatIdxBits'(i)) && lfb_done_if_beat[k][i];
      end
      lfb_done[k] &= (lfb_state_q[k] == LfbFill);
      lfb_bad[k] = (|lfb_err_q[k]) || (lfb_beat[k] && l1_rsp_i.err);
      if (lfb_done[k]) begin
        lfb_state_d[k] = lfb_bad[k] ? LfbHold : LfbWrite;
      end
      if (wr_last && (wr_sel == k[0])) begin
        lfb_state_d[k] = LfbFree;
      end
      // A line buffer bound to a withdrawn request would never receive its beats.
      if (req_withdraw && (lfb_state_q[k] == LfbFill) && (lfb_tag_q[k] == req_q.tag)) begin
        lfb_state_d[k] = LfbFree;
      end
      if (inval) begin
        lfb_state_d[k] = LfbFree;
      end
      if (take_demand[k] || take_pf[k]) begin
        lfb_state_d[k] = LfbFill;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : lfb_regs
    if (!rst_ni) begin
      lfb_state_q   <= {NumLfb{LfbFree}};
      lfb_present_q <= '0;
      lfb_err_q     <= '0;
      lfb_pf_q      <= '0;
    end else begin
      lfb_state_q <= lfb_state_d;
      for (int unsigned k = 0; k < NumLfb; k++) begin
        if (take_demand[k] || take_pf[k]) begin
          lfb_present_q[k] <= '0;
          lfb_err_q[k]     <= '0;
          lfb_pf_q[k]      <= take_pf[k];
        end else begin
          lfb_present_q[k] <= present_d[k];
          lfb_err_q[k]     <= err_d[k];
          if (lfb_touch[k]) begin
            lfb_pf_q[k] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : lfb_payload
    for (int unsigned k = 0; k < NumLfb; k++) begin
      if (take_demand[k]) begin
        lfb_line_q[k] <= lk_line;
        lfb_tag_q[k]  <= demand_adopt ? adopt_tag : free_tag;
      end else if (take_pf[k]) begin
        lfb_line_q[k] <= pf_line_q;
        lfb_tag_q[k]  <= free_tag;
      end
      for (int unsigned b = 0; b < LineBlocks; b++) begin
        if (beat_blocks[k][b]) begin
          lfb_data_q[k][b] <= l1_rsp_i.data[(b%BeatBlocks)*BlockBits+:BlockBits];
        end
      end
    end
  end

  // Bits of the response data field above the master data width are zero by the protocol.
  // verilator lint_off UNUSED
  logic unused_rsp_bits;
  assign unused_rsp_bits = ^l1_rsp_i.data;
  // verilator lint_on UNUSED

  // ---------------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------------

  assign perf_fetch_o    = lk_answer;
  assign perf_miss_o     = req_valid_q && l1_req_ready_i && !req_q.prefetch;
  assign perf_prefetch_o = req_valid_q && l1_req_ready_i && req_q.prefetch;
  assign perf_stall_o    = lk_valid_q && !kill && !lk_answer;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // A request waiting for ready stays valid; it changes only when a demand replaces it.
  l1_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_req_valid_o && !l1_req_ready_i |=> l1_req_valid_o && ($stable(
    l1_req_o
  ) || !l1_req_o.prefetch));
  l1_req_replaced_by_demand :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_req_valid_o && !l1_req_ready_i && !demand_issue |=> $stable(
    l1_req_o
  ));
  rsp_tag_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_rsp_valid_i |-> rtag_state_q[l1_rsp_i.tag] != TagFree);
  rsp_beat_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_rsp_valid_i |-> int'(l1_rsp_i.beat) < LineBeats);
  lfb_distinct_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lfb_state_q[0] != LfbFree) && (lfb_state_q[1] != LfbFree) |->
    lfb_line_q[0] != lfb_line_q[1]);
  lfb_done_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lfb_done == {((lfb_state_q[1] == LfbFill) && (&present_d[1])),
                 ((lfb_state_q[0] == LfbFill) && (&present_d[0]))});
  lfb_beat_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lfb_beat == {(rsp_live && (lfb_state_q[1] == LfbFill) && (lfb_tag_q[1] == l1_rsp_i.tag)),
                 (rsp_live && (lfb_state_q[0] == LfbFill) && (lfb_tag_q[0] == l1_rsp_i.tag))});
  tag_written_while_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_we |-> !valid_q[wr_idx]);
  lfb_beat_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lfb_beat));
  answer_needs_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_rsp_valid_o |-> lk_valid_q);
  line_t issued_line;
  assign issued_line = demand_issue ? lk_line : pf_line_q;
  issued_tag_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    demand_issue || pf_issue |=> rtag_line_q[$past(
    free_tag
  )] == $past(
    issued_line
  ));
  for (genvar t = 0; t < NumTags; t++) begin : gen_tag_assert
    for (genvar u = t + 1; u < NumTags; u++) begin : gen_pair
      one_live_request_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (rtag_state_q[t] == TagLive) && (rtag_state_q[u] == TagLive) |->
        rtag_line_q[t] != rtag_line_q[u]);
    end
  end
  fetch_addr_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_req_valid_i |-> fetch_req_i.addr[2:0] == 3'b000);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
