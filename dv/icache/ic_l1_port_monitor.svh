// ic_l1_port_monitor: watches one slot's L0/L1 port and checks the rules of the L0/L1 protocol
// (instruction-cache document): request valid until ready, payload stable unless replaced by a
// demand request (a withdrawn request was never sent and has no tag in flight); addresses in the
// fabric region; at most 2**L0TagBits requests in flight, a tag reused only after its last beat;
// at most one live request per line (live: issued after the slot's last L0 invalidate); every
// request answered by LineBeats beats with its tag, each beat index once, the first no earlier
// than three cycles after the handshake, ascending and wrapping from the first beat (a hit and
// an allocating miss from the request's critical beat, a joined miss from the allocating
// one's); beat data checked against the reference model for the L1.
class ic_l1_port_monitor;
  typedef struct {
    bit          busy;
    bit          live;
    logic [31:0] addr;
    bit          prefetch;
    longint      accepted;
    int unsigned order[$];
  } inflight_t;

  virtual ic_fetch_if vif;
  ic_cfg              cfg;
  ic_ref_model        ref_model;
  dl_axi_agent_pkg::dl_axi_mem_agent mem;
  dl_common_tb_pkg::dl_tb_report rpt;
  int unsigned        slot;
  inflight_t          tags[1 << dl_icache_pkg::L0TagBits];
  int                 trace_slot = -1;   // plusarg +trace_slot=<n>: print this slot's port
  bit                 prev_waiting;
  dl_icache_pkg::dl_l1_req_t prev_req;

  // statistics
  int unsigned        demands;
  int unsigned        prefetches;
  int unsigned        hit_order;
  int unsigned        refill_order;
  int unsigned        hits_under_miss;
  int unsigned        err_beats;
  int unsigned        withdrawn;        // requests replaced by a demand before ready
  int unsigned        withdrawn_pf;     // ... of them prefetches
  int unsigned        perf_misses;      // perf_miss_o pulses (one per demand handshake)
  int unsigned        perf_prefetches;  // perf_prefetch_o pulses (one per prefetch handshake)

  function new(virtual ic_fetch_if vif, ic_cfg cfg, ic_ref_model ref_model,
               dl_axi_agent_pkg::dl_axi_mem_agent mem, dl_common_tb_pkg::dl_tb_report rpt,
               int unsigned slot);
    this.vif       = vif;
    this.cfg       = cfg;
    this.ref_model = ref_model;
    this.mem       = mem;
    this.rpt       = rpt;
    this.slot      = slot;
    void'($value$plusargs("trace_slot=%d", trace_slot));
  endfunction

  function void reset();
    foreach (tags[i]) begin
      tags[i].busy = 1'b0;
      tags[i].order.delete();
    end
    prev_waiting = 1'b0;
  endfunction

  // The slot's L0 was invalidated at this edge: every request in flight is dead.
  function void l0_invalidated();
    foreach (tags[i]) begin
      tags[i].live = 1'b0;
    end
  endfunction

  function int unsigned critical_beat(logic [31:0] addr);
    return int'(addr[4:3]) / (4 / cfg.line_beats);
  endfunction

  // Beat order of a request (instruction-cache document, L0/L1 protocol): ascending and
  // wrapping from a first beat, which is the request's critical beat for a hit and for the
  // request that allocated the refill, and the allocating request's critical beat for one that
  // joined it; hit_order counts those that started at their own critical beat.
  function void finish(int unsigned tg);
    int unsigned crit;
    int unsigned start;
    bit          rotation;
    crit     = critical_beat(tags[tg].addr);
    start    = tags[tg].order[0];
    rotation = 1'b1;
    foreach (tags[tg].order[i]) begin
      if (tags[tg].order[i] != (start + i) % cfg.line_beats) begin
        rotation = 1'b0;
      end
    end
    rpt.check(rotation,
              $sformatf({"slot %0d tag %0d line %h: beats in order %p, not ascending and ",
                         "wrapping from the first"},
                        slot, tg, tags[tg].addr, tags[tg].order));
    if (start == crit) begin
      hit_order++;
    end else begin
      refill_order++;
    end
    tags[tg].busy = 1'b0;
    tags[tg].order.delete();
  endfunction

  function void observe(longint t);
    dl_icache_pkg::dl_l1_req_t req;
    dl_icache_pkg::dl_l1_rsp_t rsp;
    req = vif.s_l1_req;
    rsp = vif.s_l1_rsp;
    perf_misses     += vif.s_perf_miss;
    perf_prefetches += vif.s_perf_prefetch;
    if (prev_waiting) begin
      rpt.check(vif.s_l1_req_valid, $sformatf("slot %0d: L1 request %h dropped before ready",
                                              slot, prev_req.addr));
      if (vif.s_l1_req_valid && (vif.s_l1_req != prev_req)) begin
        rpt.check(!req.prefetch,
                  $sformatf("slot %0d: L1 request %h replaced by %h, which is not a demand",
                            slot, prev_req.addr, req.addr));
        withdrawn++;
        if (prev_req.prefetch) begin
          withdrawn_pf++;
        end
      end
    end
    prev_waiting = vif.s_l1_req_valid && !vif.s_l1_req_ready;
    prev_req     = req;
    if (trace_slot == int'(slot)) begin
      if (vif.s_l1_req_valid && vif.s_l1_req_ready) begin
        $display("[%0d] slot %0d L1 request tag %0d addr %h prefetch %0d", t, slot, req.tag,
                 req.addr, req.prefetch);
      end
      if (vif.s_l1_rsp_valid) begin
        $display("[%0d] slot %0d L1 beat tag %0d beat %0d err %0d", t, slot, rsp.tag, rsp.beat,
                 rsp.err);
      end
      if (vif.s_req_valid && vif.s_req_ready) begin
        $display("[%0d] slot %0d fetch accepted %h%s", t, slot, vif.s_req.addr,
                 vif.s_kill ? " (kill cycle)" : "");
      end else if (vif.s_kill) begin
        $display("[%0d] slot %0d kill", t, slot);
      end
      if (vif.s_rsp_valid) begin
        $display("[%0d] slot %0d fetch answered err %0d", t, slot, vif.s_rsp.err);
      end
      if (vif.s_flush) begin
        $display("[%0d] slot %0d fence.i", t, slot);
      end
    end
    if (vif.s_l1_rsp_valid) begin
      int unsigned tg;
      tg = int'(rsp.tag);
      if (!tags[tg].busy) begin
        rpt.error($sformatf("slot %0d: L1 beat for tag %0d, which is not in flight", slot, tg));
      end else begin
        int unsigned beat;
        logic [31:0] line;
        beat = int'(rsp.beat);
        line = {tags[tg].addr[31:5], 5'd0};
        rpt.check(beat < cfg.line_beats, $sformatf("slot %0d: beat index %0d", slot, beat));
        foreach (tags[tg].order[i]) begin
          rpt.check(tags[tg].order[i] != beat, $sformatf("slot %0d tag %0d: beat %0d twice", slot,
                                                         tg, beat));
        end
        if (tags[tg].order.size() == 0) begin
          rpt.check(t >= tags[tg].accepted + 3,
                    $sformatf("slot %0d tag %0d: first beat %0d cycles after the request", slot,
                              tg, t - tags[tg].accepted));
          if ((beat != 0) && (mem.drv.reads_open > 0)) begin
            hits_under_miss++;
          end
        end
        tags[tg].order.push_back(beat);
        if (rsp.err) begin
          err_beats++;
        end
        for (int unsigned b = 0; b < cfg.beat_bytes / 8; b++) begin
          logic [31:0] a;
          string       msg;
          a   = line + 32'(beat * cfg.beat_bytes + 8 * b);
          msg = ref_model.check(ref_model.l1_observer(), a, rsp.data[64*b+:64], rsp.err,
                                tags[tg].accepted);
          rpt.check(msg == "", $sformatf("slot %0d L1 beat %0d (tag %0d, request of cycle %0d): %s",
                                         slot, beat, tg, tags[tg].accepted, msg));
        end
        if (tags[tg].order.size() == cfg.line_beats) begin
          finish(tg);
        end
      end
    end
    if (vif.s_l1_req_valid && vif.s_l1_req_ready) begin
      int unsigned tg;
      tg = int'(req.tag);
      rpt.check(req.addr[31] && (req.addr[2:0] == 3'b000),
                $sformatf("slot %0d: L1 request address %h outside the fabric region or unaligned",
                          slot, req.addr));
      rpt.check(!tags[tg].busy, $sformatf("slot %0d: tag %0d reused before its last beat", slot,
                                          tg));
      foreach (tags[i]) begin
        if (tags[i].busy && tags[i].live) begin
          rpt.check(tags[i].addr[31:5] != req.addr[31:5],
                    $sformatf("slot %0d: second live request for line %h (tags %0d and %0d)",
                              slot, {req.addr[31:5], 5'd0}, i, tg));
        end
      end
      tags[tg].busy     = 1'b1;
      tags[tg].live     = 1'b1;
      tags[tg].addr     = req.addr;
      tags[tg].prefetch = req.prefetch;
      tags[tg].accepted = t;
      tags[tg].order.delete();
      if (req.prefetch) begin
        prefetches++;
      end else begin
        demands++;
      end
    end
  endfunction

  function int unsigned in_flight();
    int unsigned n;
    n = 0;
    foreach (tags[i]) begin
      n += tags[i].busy;
    end
    return n;
  endfunction
endclass
