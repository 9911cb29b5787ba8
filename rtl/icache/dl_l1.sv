// dl_l1: shared set-associative L1 instruction cache, 32-byte lines, tree pseudo-LRU.
// L0 ports: round-robin arbitration, one lookup per cycle (request valid/ready, grant when the
// lookup stage is free or completes). A hit queues a line read from the way's one-port data RAM
// (critical beat first, one beat per cycle); a miss allocates an MSHR or joins the live one for
// the line, or waits in a park buffer (dl_l1_park), so hits go on under misses. A refill reads
// the line critical beat first (dl_l1_mshr); each R beat is broadcast to every waiting L0 in the
// next cycle and kept in the MSHR's line buffer until written to the victim way. Hit reads go
// first on a way's RAM; a refill write takes the other cycles, and one held back goes first in
// the next. A hit read waits for a refill beat only if that beat is for its own slot.
// Responses: LineBeats beats per request with the L0's tag, no ready.
// Invalidate (any slot's fence.i or the cluster's): every valid bit cleared for lookups from the
// next cycle; refills in flight still answer their waiters but are not allocated.
// Latency: request handshake at t, lookup t+1, hit read t+2, first hit beat on l0_rsp at t+3.
// Specification: the instruction-cache document.
module dl_l1 #(
  parameter dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter type             l1_req_t   = dl_icache_pkg::dl_l1_req_t,
  parameter type             l1_rsp_t   = dl_icache_pkg::dl_l1_rsp_t,
  parameter type             src_req_t  = logic,
  parameter type             src_resp_t = logic
) (
  // clock and reset
  input  logic                             clk_i,
  input  logic                             rst_ni,
  // L0 ports, one per core slot
  input  logic      [    Cfg.NumCores-1:0] l0_req_valid_i,
  input  l1_req_t   [    Cfg.NumCores-1:0] l0_req_i,
  output logic      [    Cfg.NumCores-1:0] l0_req_ready_o,
  output logic      [    Cfg.NumCores-1:0] l0_rsp_valid_o,
  output l1_rsp_t   [    Cfg.NumCores-1:0] l0_rsp_o,
  // invalidate: each slot's fence.i, the cluster's invalidate
  input  logic      [    Cfg.NumCores-1:0] flush_i,
  input  logic                             inval_i,
  // fabric burst source
  input  logic      [Cfg.AxiAddrBits-32:0] fabric_upper_bits_i,
  output src_req_t                         src_req_o,
  input  src_resp_t                        src_resp_i,
  // performance events, one-cycle pulses
  output logic                             perf_lookup_o,
  output logic                             perf_hit_o,
  output logic                             perf_miss_o,
  output logic                             perf_merge_o,
  output logic                             perf_prefetch_o,
  output logic                             perf_lookup_stall_o,
  output logic                             perf_read_stall_o
);

  import dl_icache_pkg::*;

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_l1: invalid configuration");
  end

  localparam int unsigned NumSlots = Cfg.NumCores;
  localparam int unsigned SlotBits = $clog2(NumSlots);
  localparam int unsigned Ways = Cfg.L1Ways;
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned Sets = dl_pkg::dl_l1_sets(Cfg);
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned LineBits = 32 - LineOffBits;
  localparam int unsigned TagBits = LineBits - SetBits;
  localparam int unsigned LineBeats = dl_pkg::dl_line_beats(Cfg);
  localparam int unsigned BeatBits = (LineBeats > 1) ? $clog2(LineBeats) : 1;
  localparam int unsigned DataBits = Cfg.MstDataBits;
  localparam int unsigned RamWords = Sets * LineBeats;
  localparam int unsigned Mshrs = Cfg.L1Mshrs;
  localparam int unsigned MshrBits = (Mshrs > 1) ? $clog2(Mshrs) : 1;
  localparam int unsigned HqDepth = 4;
  localparam int unsigned HqBits = $clog2(HqDepth);
  localparam int unsigned ParkDepth = 2;

  if ((LineBeats < 2) || (BeatBits > BeatIdxBits) || (DataBits > RspDataBits)) begin : gen_chk
    $fatal(1, "dl_l1: the line must be two or four master beats");
  end

  typedef logic [LineBits-1:0] line_t;
  typedef logic [SetBits-1:0] set_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [WayBits-1:0] way_t;
  typedef logic [BeatBits-1:0] beat_t;

  // A hit waiting for its line read.
  typedef struct packed {
    logic [SlotBits-1:0]  slot;
    logic [L0TagBits-1:0] tag;
    set_t                 set;
    way_t                 way;
    beat_t                crit;
  } hit_entry_t;

  // A parked lookup; need_mshr: it waits for a free MSHR (not for the refill of its own line).
  typedef struct packed {
    logic [SlotBits-1:0] slot;
    l1_req_t             req;
    logic                need_mshr;
  } park_entry_t;

  logic inval;
  assign inval = (|flush_i) || inval_i;

  // ---------------------------------------------------------------------------------------------
  // Tag array, valid bits, pseudo-LRU state (flops)
  // ---------------------------------------------------------------------------------------------

  tag_t    [    Sets-1:0][Ways-1:0] tags_q;
  logic    [    Sets-1:0][Ways-1:0] valid_q;
  logic    [    Sets-1:0][Ways-1:0] valid_d;
  logic    [    Sets-1:0][Ways-2:0] plru_q;

  // ---------------------------------------------------------------------------------------------
  // Arbitration and lookup stage
  // ---------------------------------------------------------------------------------------------

  logic    [NumSlots-1:0]           arb_gnt;
  logic    [SlotBits-1:0]           arb_idx;
  logic                             arb_valid;
  logic                             lk_ready;
  logic                             arb_ready;  // the lookup stage takes an L0 request
  logic                             lk_valid_q;
  logic    [SlotBits-1:0]           lk_slot_q;
  l1_req_t                          lk_req_q;

  dl_rr_arb #(
    .NumReq   (NumSlots),
    .LockGrant(1'b0)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (l0_req_valid_i),
    .ready_i  (arb_ready),
    .gnt_o    (arb_gnt),
    .gnt_idx_o(arb_idx),
    .valid_o  (arb_valid)
  );

  assign l0_req_ready_o = arb_gnt & {NumSlots{arb_ready}};

  line_t                                     lk_line;
  set_t                                      lk_set;
  tag_t                                      lk_tag;
  logic        [     Ways-1:0]               way_hit;
  way_t                                      hit_way;
  logic                                      hit;
  logic        [    Mshrs-1:0]               mshr_valid;
  logic        [    Mshrs-1:0]               mshr_live;
  logic        [    Mshrs-1:0]               mshr_started;
  logic        [    Mshrs-1:0]               mshr_starting;
  line_t       [    Mshrs-1:0]               mshr_line;
  way_t        [    Mshrs-1:0]               mshr_way;
  logic        [    Mshrs-1:0][NumSlots-1:0] mshr_waiters;
  logic                                      mshr_free_ok;
  logic        [ MshrBits-1:0]               mshr_free_idx;
  logic        [    Mshrs-1:0]               mshr_match;
  logic        [    Mshrs-1:0]               join_cand;
  logic        [ MshrBits-1:0]               join_idx;
  logic        [     Ways-1:0]               reserved;
  way_t                                      victim;
  logic                                      victim_ok;
  way_t                                      plru_victim;
  logic        [     Ways-2:0]               plru_next;
  logic                                      hq_full;
  logic                                      do_hit;
  logic                                      do_join;
  logic                                      do_alloc;
  logic                                      lk_done;
  logic                                      victim_block;
  logic                                      do_park;
  logic                                      park_retry;
  logic                                      lk_from_park_q;  // the lookup is a parked one, retried
  logic                                      park_space;
  logic                                      park_any;
  logic                                      park_head_valid;
  logic                                      park_head_ready;
  park_entry_t                               park_head;
  park_entry_t                               park_push;
  logic        [ParkDepth-1:0]               park_valid;
  logic        [ParkDepth-1:0]               park_first;  // parked with a demand's claim
  logic                                      push_first;
  logic                                      lk_first_q;  // the retried lookup had the claim
  park_entry_t [ParkDepth-1:0]               park_entries;
  logic                                      park_wait;  // a parked miss waits for an MSHR
  logic                                      park_claim;  // ... with a demand's claim
  logic                                      can_alloc;
  logic                                      order_ok;
  logic                                      do_swap;

  assign lk_line = lk_req_q.addr[31:LineOffBits];
  assign lk_set  = lk_line[SetBits-1:0];
  assign lk_tag  = lk_line[LineBits-1:SetBits];

  always_comb begin : tag_compare
    for (int unsigned w = 0; w < Ways; w++) begin
      way_hit[w] = valid_q[lk_set][w] && (tags_q[lk_set][w] == lk_tag);
    end
  end

  dl_onehot_to_bin #(
    .Width(Ways)
  ) u_hit_way (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .onehot_i(way_hit),
    .bin_o   (hit_way)
  );

  assign hit = |way_hit;

  // A lookup joins only before the refill's first R beat is accepted, so that the waiter gets
  // every beat and its first beat comes at least two cycles after the lookup. A slot joins at
  // most once: a slot that already waits on the MSHR (its earlier request was
  // sent before an L0 invalidate but reached the L1 after the L1's invalidate) waits for the
  // refill to end and then hits.
  always_comb begin : mshr_compare
    for (int unsigned m = 0; m < Mshrs; m++) begin
      mshr_match[m] = mshr_live[m] && (mshr_line[m] == lk_line);
      join_cand[m]  = mshr_match[m] && !mshr_started[m] && !mshr_starting[m] &&
                      !mshr_waiters[m][lk_slot_q];
    end
  end

  // At most one live MSHR per line, so join_cand is one-hot or zero.
  dl_onehot_to_bin #(
    .Width(Mshrs)
  ) u_join_idx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .onehot_i(join_cand),
    .bin_o   (join_idx)
  );

  // ---------------------------------------------------------------------------------------------
  // Hit queue and hit reader
  // ---------------------------------------------------------------------------------------------

  hit_entry_t [HqDepth-1:0] hq_q;
  logic [HqDepth-1:0] hq_valid_q;
  logic [HqBits-1:0] hq_head_q;
  logic [HqBits-1:0] hq_tail_q;
  logic hq_pop;
  hit_entry_t hq_push_entry;

  logic rd_active;  // the hit queue's head is being read
  hit_entry_t rd_ent;
  beat_t rd_cnt_q;
  logic rd_issue_ok;
  logic rd_issue;
  logic rd_last;
  beat_t rd_beat;

  logic rs_valid_q;  // a hit beat was read in the previous cycle
  logic [SlotBits-1:0] rs_slot_q;
  logic [L0TagBits-1:0] rs_tag_q;
  beat_t rs_beat_q;
  way_t rs_way_q;

  // fill from the MSHRs
  logic [NumSlots-1:0] r_waiters;
  logic fill_valid;
  beat_t fill_beat;
  logic [DataBits-1:0] fill_data;
  logic fill_err;
  logic [NumSlots-1:0] fill_waiters;
  logic [NumSlots-1:0][L0TagBits-1:0] fill_tags;
  // data-RAM writes of refill beats, completion of refills
  logic wr_valid;
  logic wr_prio;
  way_t wr_way;
  line_t wr_line;
  beat_t wr_beat;
  logic [DataBits-1:0] wr_data;
  logic wr_go;
  logic done;
  logic done_allocate;
  line_t done_line;
  way_t done_way;
  logic rd_way_busy;  // a write with priority uses the hit read's way
  logic rd_slot_busy;  // a refill beat for the hit read's slot uses its response port next

  assign hq_full = &hq_valid_q;

  // A way is reserved while a refill or a queued or active hit read points at it.
  always_comb begin : way_reservation
    reserved = '0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (mshr_valid[m] && (mshr_line[m][SetBits-1:0] == lk_set)) begin
        reserved[mshr_way[m]] = 1'b1;
      end
    end
    for (int unsigned e = 0; e < HqDepth; e++) begin
      if (hq_valid_q[e] && (hq_q[e].set == lk_set)) begin
        reserved[hq_q[e].way] = 1'b1;
      end
    end
  end

  dl_plru #(
    .Ways(Ways)
  ) u_plru (
    .state_i (plru_q[lk_set]),
    .access_i(do_hit ? hit_way : victim),
    .state_o (plru_next),
    .victim_o(plru_victim)
  );

  // Victim: the lowest invalid way that is free, else the pseudo-LRU way if it is free, else
  // the lowest free way.
  always_comb begin : victim_choice
    logic found_invalid;
    logic found_free;
    way_t lowest_invalid;
    way_t lowest_free;
    found_invalid  = 1'b0;
    found_free     = 1'b0;
    lowest_invalid = '0;
    lowest_free    = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!reserved[w]) begin
        found_free  = 1'b1;
        lowest_free = way_t'(w);
        if (!valid_q[lk_set][w]) begin
          found_invalid  = 1'b1;
          lowest_invalid = way_t'(w);
        end
      end
    end
    victim_ok = found_free;
    if (found_invalid) begin
      victim = lowest_invalid;
    end else if (!reserved[plru_victim]) begin
      victim = plru_victim;
    end else begin
      victim = lowest_free;
    end
  end

  // Allocation order: a miss with a demand's claim (a demand, or a prefetch that a demand has
  // passed) before one without, the older before the younger among misses of one rank. The park
  // buffer keeps the entries with the claim ahead of the others (first flag; a demand that
  // passes parked prefetches gives them the claim, so none is passed twice), so its head ranks
  // first and a retried lookup allocates when it can. A new demand waits behind parked misses
  // with the claim that wait for an MSHR, a new prefetch behind every parked miss that waits
  // for one. A lookup held back by the order parks; with the park buffer
  // full it changes places with the head (do_swap: the lookup parks, the head enters the lookup
  // stage and allocates next cycle). Only if the head may not be retried yet (it waits for the
  // refill of its own line) does the lookup allocate out of order, since the lookup stage must
  // never wait for the park buffer, whose head can only be retried through the lookup stage. A
  // missing victim way (every way of the set reserved) and a full hit queue hold the lookup
  // stage.
  always_comb begin : park_claims
    park_wait  = 1'b0;
    park_claim = 1'b0;
    for (int unsigned e = 0; e < ParkDepth; e++) begin
      if (park_valid[e] && park_entries[e].need_mshr) begin
        park_wait = 1'b1;
        if (park_first[e]) begin
          park_claim = 1'b1;
        end
      end
    end
  end

  assign can_alloc = lk_valid_q && !hit && !(|mshr_match) && mshr_free_ok && victim_ok;
  assign order_ok = lk_from_park_q || !(park_claim || (lk_req_q.prefetch && park_wait));
  assign do_swap = can_alloc && !order_ok && !park_space && park_head_ready;
  assign do_hit = lk_valid_q && hit && !hq_full;
  assign do_join = lk_valid_q && !hit && (|join_cand);
  assign do_alloc = can_alloc && (order_ok || (!park_space && !park_head_ready));
  assign victim_block = lk_valid_q && !hit && !(|mshr_match) && mshr_free_ok && !victim_ok;
  assign do_park      = lk_valid_q && !hit && !do_join && !do_alloc && !victim_block &&
                        (park_space || do_swap);
  assign lk_done = do_hit || do_join || do_alloc || do_park;
  assign lk_ready = !lk_valid_q || lk_done;
  // A parked lookup that may go on takes the lookup stage ahead of the L0 requests; one that
  // waits for an MSHR only while one is free, so that a retry that cannot allocate does not
  // send it behind the entries parked after it.
  assign park_retry = park_head_ready && lk_ready && (mshr_free_ok || !park_head.need_mshr);
  assign arb_ready = lk_ready && !park_retry;

  dl_l1_park #(
    .entry_t(park_entry_t),
    .Depth  (ParkDepth)
  ) u_park (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (do_park),
    .push_entry_i(park_push),
    .push_ready_i(can_alloc),
    .push_first_i(push_first),
    .push_head_i (lk_from_park_q),
    .age_i       (do_alloc && !lk_from_park_q && !lk_req_q.prefetch),
    .space_o     (park_space),
    .wake_i      (done),
    .head_valid_o(park_head_valid),
    .head_ready_o(park_head_ready),
    .head_entry_o(park_head),
    .pop_i       (park_retry),
    .any_o       (park_any),
    .valid_o     (park_valid),
    .first_o     (park_first),
    .entries_o   (park_entries)
  );

  assign park_push.slot = lk_slot_q;
  assign park_push.req = lk_req_q;
  assign park_push.need_mshr = !(|mshr_match);
  // A demand, or a retried prefetch that a demand has passed, keeps a demand's claim.
  assign push_first = park_push.need_mshr && (!lk_req_q.prefetch || (lk_from_park_q && lk_first_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin : lookup_regs
    if (!rst_ni) begin
      lk_valid_q     <= 1'b0;
      lk_from_park_q <= 1'b0;
    end else begin
      if (park_retry || (arb_valid && arb_ready)) begin
        lk_valid_q     <= 1'b1;
        lk_from_park_q <= park_retry;
      end else if (lk_done) begin
        lk_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : lookup_payload
    if (park_retry) begin
      lk_slot_q  <= park_head.slot;
      lk_req_q   <= park_head.req;
      lk_first_q <= park_first[0];
    end else if (arb_valid && arb_ready) begin
      lk_slot_q <= arb_idx;
      lk_req_q  <= l0_req_i[arb_idx];
    end
  end

  // Hit queue: a small circular buffer whose entries are visible to the way reservation.
  assign hq_push_entry.slot = lk_slot_q;
  assign hq_push_entry.tag  = lk_req_q.tag;
  assign hq_push_entry.set  = lk_set;
  assign hq_push_entry.way  = hit_way;
  assign hq_push_entry.crit = beat_t'(lk_req_q.addr[LineOffBits-1:3] >> (BlockIdxBits - BeatBits));

  // The hit reader works on the head entry in place; it leaves the queue with its last read.
  // It yields its way's RAM to a write held back in the previous cycle, and its slot's response
  // port to a refill beat accepted now for that slot (the fill drives the port next cycle).
  assign rd_active          = hq_valid_q[hq_head_q];
  assign rd_ent             = hq_q[hq_head_q];
  assign rd_way_busy        = wr_valid && wr_prio && (wr_way == rd_ent.way);
  assign rd_slot_busy       = r_waiters[rd_ent.slot];
  assign rd_issue_ok        = !rd_way_busy && !rd_slot_busy;
  assign rd_issue           = rd_active && rd_issue_ok;
  // A write goes unless the hit reader has a read of the same way and the write no priority;
  // it does not look at the response-port hold, so it does not wait for the R channel.
  assign wr_go              = wr_valid && (wr_prio || !(rd_active && (rd_ent.way == wr_way)));
  assign rd_last            = rd_issue && (rd_cnt_q == beat_t'(LineBeats - 1));
  assign rd_beat            = rd_ent.crit + rd_cnt_q;
  assign hq_pop             = rd_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin : hq_ctrl_regs
    if (!rst_ni) begin
      hq_valid_q <= '0;
      hq_head_q  <= '0;
      hq_tail_q  <= '0;
      rd_cnt_q   <= '0;
      rs_valid_q <= 1'b0;
    end else begin
      if (do_hit) begin
        hq_valid_q[hq_tail_q] <= 1'b1;
        hq_tail_q             <= hq_tail_q + 1'b1;
      end
      if (hq_pop) begin
        hq_valid_q[hq_head_q] <= 1'b0;
        hq_head_q             <= hq_head_q + 1'b1;
      end
      if (rd_last) begin
        rd_cnt_q <= '0;
      end else if (rd_issue) begin
        rd_cnt_q <= rd_cnt_q + 1'b1;
      end
      rs_valid_q <= rd_issue;
    end
  end

  always_ff @(posedge clk_i) begin : hq_payload_regs
    if (do_hit) begin
      hq_q[hq_tail_q] <= hq_push_entry;
    end
    if (rd_issue) begin
      rs_slot_q <= rd_ent.slot;
      rs_tag_q  <= rd_ent.tag;
      rs_beat_q <= rd_beat;
      rs_way_q  <= rd_ent.way;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MSHRs and the fabric port
  // ---------------------------------------------------------------------------------------------

  logic [NumSlots-1:0] lk_slot_onehot;
  always_comb begin : slot_decode
    lk_slot_onehot = '0;
    lk_slot_onehot[lk_slot_q] = 1'b1;
  end

  dl_l1_mshr #(
    .Cfg       (Cfg),
    .src_req_t (src_req_t),
    .src_resp_t(src_resp_t)
  ) u_mshr (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .inval_i            (inval),
    .alloc_i            (do_alloc),
    .alloc_line_i       (lk_line),
    .alloc_way_i        (victim),
    .alloc_slot_i       (lk_slot_onehot),
    .alloc_tag_i        (lk_req_q.tag),
    .alloc_crit_i       (hq_push_entry.crit),
    .join_i             (do_join),
    .join_idx_i         (join_idx),
    .join_slot_i        (lk_slot_onehot),
    .join_tag_i         (lk_req_q.tag),
    .free_ok_o          (mshr_free_ok),
    .free_idx_o         (mshr_free_idx),
    .valid_o            (mshr_valid),
    .live_o             (mshr_live),
    .started_o          (mshr_started),
    .starting_o         (mshr_starting),
    .line_o             (mshr_line),
    .way_o              (mshr_way),
    .waiters_o          (mshr_waiters),
    .r_waiters_o        (r_waiters),
    .fill_valid_o       (fill_valid),
    .fill_beat_o        (fill_beat),
    .fill_data_o        (fill_data),
    .fill_err_o         (fill_err),
    .fill_waiters_o     (fill_waiters),
    .fill_tags_o        (fill_tags),
    .wr_valid_o         (wr_valid),
    .wr_prio_o          (wr_prio),
    .wr_way_o           (wr_way),
    .wr_line_o          (wr_line),
    .wr_beat_o          (wr_beat),
    .wr_data_o          (wr_data),
    .wr_go_i            (wr_go),
    .done_o             (done),
    .done_allocate_o    (done_allocate),
    .done_line_o        (done_line),
    .done_way_o         (done_way),
    .fabric_upper_bits_i(fabric_upper_bits_i),
    .src_req_o          (src_req_o),
    .src_resp_i         (src_resp_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Data RAMs, one per way: hit reads first, refill writes in the other cycles
  // ---------------------------------------------------------------------------------------------

  logic [Ways-1:0][DataBits-1:0] ram_rdata;
  logic [Ways-1:0]               ram_wr;
  logic [Ways-1:0]               ram_rd;
  set_t                          wr_set;
  set_t                          done_set;

  assign wr_set   = wr_line[SetBits-1:0];
  assign done_set = done_line[SetBits-1:0];

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    logic [$clog2(RamWords)-1:0] ram_addr;

    assign ram_wr[w] = wr_go && (wr_way == way_t'(w));
    assign ram_rd[w] = rd_issue && (rd_ent.way == way_t'(w));
    assign ram_addr  = ram_wr[w] ? {wr_set, wr_beat} : {rd_ent.set, rd_beat};

    dl_ram_1p #(
      .Words(RamWords),
      .Width(DataBits)
    ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_wr[w] || ram_rd[w]),
      .we_i   (ram_wr[w]),
      .addr_i (ram_addr),
      .wdata_i(wr_data),
      .rdata_o(ram_rdata[w])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Responses: a refill beat to every waiter, a hit beat to its slot (never the same slot)
  // ---------------------------------------------------------------------------------------------

  always_comb begin : responses
    for (int unsigned s = 0; s < NumSlots; s++) begin
      l0_rsp_o[s]       = '0;
      l0_rsp_valid_o[s] = 1'b0;
      if (fill_waiters[s]) begin
        l0_rsp_valid_o[s]              = fill_waiters[s];
        l0_rsp_o[s].tag                = fill_tags[s];
        l0_rsp_o[s].beat               = BeatIdxBits'(fill_beat);
        l0_rsp_o[s].data[DataBits-1:0] = fill_data;
        l0_rsp_o[s].err                = fill_err;
      end else begin
        l0_rsp_valid_o[s]              = rs_valid_q && (rs_slot_q == SlotBits'(s));
        l0_rsp_o[s].tag                = rs_tag_q;
        l0_rsp_o[s].beat               = BeatIdxBits'(rs_beat_q);
        l0_rsp_o[s].data[DataBits-1:0] = ram_rdata[rs_way_q];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tag, valid and pseudo-LRU update
  // ---------------------------------------------------------------------------------------------

  always_comb begin : valid_next
    valid_d = valid_q;
    if (do_alloc) begin
      valid_d[lk_set][victim] = 1'b0;
    end
    if (done_allocate) begin
      valid_d[done_set][done_way] = 1'b1;
    end
    if (inval) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : valid_regs
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      valid_q <= valid_d;
      if (do_hit || do_alloc) begin
        plru_q[lk_set] <= plru_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin : tag_regs
    if (do_alloc) begin
      tags_q[lk_set][victim] <= lk_tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------------

  assign perf_lookup_o       = do_hit || do_join || do_alloc;
  assign perf_hit_o          = do_hit;
  assign perf_miss_o         = do_alloc;
  assign perf_merge_o        = do_join;
  assign perf_prefetch_o     = (do_hit || do_join || do_alloc) && lk_req_q.prefetch;
  assign perf_lookup_stall_o = lk_valid_q && !lk_done;
  assign perf_read_stall_o   = rd_active && !rd_issue_ok;

  // verilator lint_off UNUSED
  logic unused_lookup;
  assign unused_lookup = ^{park_head_valid, park_any, mshr_free_idx,
                           lk_req_q.addr[2:0], fill_valid, wr_line[LineBits-1:SetBits],
                           done_line[LineBits-1:SetBits]};
  // verilator lint_on UNUSED

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lk_valid_q |-> $onehot0(way_hit));
  hit_not_in_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lk_valid_q && hit |-> !(|mshr_match));
  one_live_mshr_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lk_valid_q |-> $onehot0(mshr_match));
  hq_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_hit |-> !hq_valid_q[hq_tail_q]);
  // A slot's response port carries a refill beat or a hit beat, never both.
  rsp_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_waiters[rs_slot_q] && rs_valid_q));
  // One request per way RAM and cycle; a held-back write always goes in the next cycle.
  ram_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ram_wr & ram_rd) == '0);
  write_prio :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid && wr_prio |-> wr_go);
  // A refill writes only the way it reserved: never the line of a queued or active hit read.
  logic write_hits_queued;
  always_comb begin : write_hit_check
    write_hits_queued = 1'b0;
    for (int unsigned e = 0; e < HqDepth; e++) begin
      if (hq_valid_q[e] && (hq_q[e].set == wr_set) && (hq_q[e].way == wr_way)) begin
        write_hits_queued = 1'b1;
      end
    end
  end
  write_reserved_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_go |-> !write_hits_queued);
  // A change of places pops the park buffer's head into the lookup stage in the same cycle.
  swap_retries_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_swap |-> park_retry && do_park);
  // A lookup never waits behind a parked miss that waits for its own line's refill.
  alloc_not_blocked_by_line_waiters :
  assert property (@(posedge clk_i) disable iff (!rst_ni) can_alloc && !park_wait |-> do_alloc);
  victim_unreserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_alloc |-> !reserved[victim]);
  // The pseudo-LRU state written by a hit or an allocation never names the way just used as the
  // set's next victim.
  logic chk_valid_q;
  set_t chk_set_q;
  way_t chk_way_q;
  way_t chk_victim;
  // verilator lint_off UNUSED
  logic [Ways-2:0] chk_state;  // the state after a further access: not needed here
  // verilator lint_on UNUSED
  always_ff @(posedge clk_i or negedge rst_ni) begin : plru_check_regs
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
    end else begin
      chk_valid_q <= do_hit || do_alloc;
    end
  end
  always_ff @(posedge clk_i) begin : plru_check_payload
    chk_set_q <= lk_set;
    chk_way_q <= do_hit ? hit_way : victim;
  end
  dl_plru #(
    .Ways(Ways)
  ) u_plru_check (
    .state_i (plru_q[chk_set_q]),
    .access_i(chk_way_q),
    .state_o (chk_state),
    .victim_o(chk_victim)
  );
  plru_not_last_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_valid_q |-> chk_victim != chk_way_q);
  for (genvar s = 0; s < NumSlots; s++) begin : gen_req_assert
    // An L0 request stays valid until ready; it may only be replaced by a demand request.
    l0_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      l0_req_valid_i[s] && !l0_req_ready_o[s] |=> l0_req_valid_i[s] && ($stable(
      l0_req_i[s]
    ) || !l0_req_i[s].prefetch));
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
