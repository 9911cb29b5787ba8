// ic_ref_model: what a fetch may return, from the memory image and the instruction-cache rules
// of the specification (instruction-cache document; unit interfaces, instruction cache):
// - a fetch of core address a reads AXI address {fabric upper bits, a[30:0]};
// - without err, the data are the image's 8 bytes there, or an older content of that block
//   that was replaced before an invalidate reaching this observer and fetched before it: the
//   observers are each slot's L0 (its fence.i, the cluster invalidate, reset) and the L1 (every
//   fence.i, the cluster invalidate, reset); a fetch accepted in or after the invalidate cycle
//   sees only data written before the invalidate;
// - err only where the memory answered an error for the beat holding the block, and always for
//   a block in a permanent error region (an error line is never allocated, so it never hits);
// - the order in which L1 misses take MSHRs (the document's allocation order, alloc_order).
class ic_ref_model;
  // An L1 request as the L1 took it (for alloc_order): its line, its kind, its handshake cycle.
  typedef struct {
    logic [31:0] line;
    bit          prefetch;
    longint      accepted;
  } l1_req_t;

  typedef struct {
    logic [63:0] value;
    longint      expire[dl_pkg::MaxCores + 1];
  } stale_t;

  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  ic_cfg                              cfg;
  dl_axi_agent_pkg::dl_axi_mem_agent  mem;
  stale_t                             stale[logic [31:0]][$];
  int unsigned                        changes;
  int unsigned                        stale_served;

  function new(ic_cfg cfg, dl_axi_agent_pkg::dl_axi_mem_agent mem);
    this.cfg = cfg;
    this.mem = mem;
  endfunction

  function int unsigned l1_observer();
    return cfg.num_cores;
  endfunction

  function logic [63:0] axi_addr(logic [31:0] addr);
    return {24'd0, cfg.upper_bits, addr[30:0]};
  endfunction

  function logic [63:0] beat_addr(logic [31:0] addr);
    return axi_addr(addr) & ~64'(cfg.beat_bytes - 1);
  endfunction

  function logic [63:0] block(logic [31:0] addr);
    return mem.image.read64(axi_addr({addr[31:3], 3'b000}));
  endfunction

  // A block in a region that always answers an error.
  function bit perm_err(logic [31:0] addr);
    foreach (mem.drv.regions[i]) begin
      if ((mem.drv.regions[i].shots < 0) && mem.drv.regions[i].on_read &&
          mem.drv.regions[i].covers(beat_addr(addr))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit was_errored(logic [31:0] addr);
    return mem.drv.err_beat_addr.exists(beat_addr(addr));
  endfunction

  // The test changes a line of the image: every block keeps its old content as stale.
  function void change_line(logic [31:0] line_addr);
    for (int unsigned b = 0; b < 4; b++) begin
      logic [31:0] a;
      stale_t      st;
      a        = {line_addr[31:5], 5'd0} + 32'(8 * b);
      st.value = block(a);
      foreach (st.expire[o]) begin
        st.expire[o] = Never;
      end
      stale[a].push_back(st);
      for (int unsigned k = 0; k < 8; k++) begin
        mem.image.write_byte(axi_addr(a) + 64'(k), byte'($urandom));
      end
    end
    changes++;
  endfunction

  // An invalidate reached observer o at the edge of cycle t.
  function void invalidate(int unsigned o, longint t);
    foreach (stale[a]) begin
      foreach (stale[a][i]) begin
        if (stale[a][i].expire[o] == Never) begin
          stale[a][i].expire[o] = t;
        end
      end
    end
  endfunction

  function void invalidate_all(longint t);
    for (int unsigned o = 0; o <= cfg.num_cores; o++) begin
      invalidate(o, t);
    end
  endfunction

  // "" when observer o may return (data, err) for a block fetched at cycle t, else the reason.
  function string check(int unsigned o, logic [31:0] addr, logic [63:0] data, bit err, longint t);
    logic [63:0] want;
    if (err) begin
      if (!was_errored(addr)) begin
        return $sformatf("err on block %h, but the memory answered no error for its beat", addr);
      end
      return "";
    end
    if (perm_err(addr)) begin
      return $sformatf("block %h of an error region answered without err (data %h)", addr, data);
    end
    want = block(addr);
    if (data == want) begin
      return "";
    end
    if (stale.exists({addr[31:3], 3'b000})) begin
      foreach (stale[{addr[31:3], 3'b000}][i]) begin
        if ((stale[{addr[31:3], 3'b000}][i].value == data) &&
            (t < stale[{addr[31:3], 3'b000}][i].expire[o])) begin
          stale_served++;
          return "";
        end
      end
      return $sformatf({"block %h: data %h, expected %h (the block changed %0d times; no older ",
                        "content allowed at cycle %0d)"},
                       addr, data, want, stale[{addr[31:3], 3'b000}].size(), t);
    end
    return $sformatf("block %h: data %h, expected %h", addr, data, want);
  endfunction

  // The lines in the order in which they take MSHRs (instruction-cache document, Pipeline,
  // allocation order), for requests of distinct lines that all miss in the L1, starting with
  // every MSHR free. A request is looked up one cycle after its handshake; an MSHR is free
  // again cfg.mshr_free_cycles after the last R beat of its refill (Ordering and bandwidth,
  // line completion: the beat is written in the next cycle, the valid bit set in the one
  // after, the MSHR free from the third); an MSHR freed in a cycle serves the lookup of that
  // cycle too. Misses that
  // wait are in two groups, each oldest first: those with a demand's claim (demands, and the
  // prefetches a demand has passed) and the other prefetches. A waiting demand joins the first
  // group at its end and passes every prefetch of the second, which then join the first group
  // behind it (no prefetch is passed twice). Each free MSHR goes to the head of the first
  // group, else to the head of the second. rlast: the cycles of the refills' last R beats.
  function void alloc_order(l1_req_t reqs[$], longint rlast[$], output logic [31:0] order[$]);
    l1_req_t     claim[$];
    l1_req_t     rest[$];
    int unsigned free;
    int unsigned next_req;
    int unsigned next_free;
    order.delete();
    free      = cfg.mshrs;
    next_req  = 0;
    next_free = 0;
    while (next_req < reqs.size() || claim.size() > 0 || rest.size() > 0) begin
      longint t_req;
      longint t_free;
      t_req  = (next_req < reqs.size()) ? reqs[next_req].accepted + 1 : Never;
      t_free = (next_free < rlast.size()) ? rlast[next_free] + longint'(cfg.mshr_free_cycles) :
                                            Never;
      if ((t_req == Never) && (t_free == Never)) begin
        break;   // misses still waiting, but no refill left to end: the caller compares sizes
      end
      if (t_free <= t_req) begin
        free++;
        next_free++;
      end
      if (t_req <= t_free) begin
        if (reqs[next_req].prefetch) begin
          rest.push_back(reqs[next_req]);
        end else begin
          claim.push_back(reqs[next_req]);
          foreach (rest[i]) begin
            claim.push_back(rest[i]);
          end
          rest.delete();
        end
        next_req++;
      end
      while ((free > 0) && (claim.size() + rest.size() > 0)) begin
        if (claim.size() > 0) begin
          order.push_back(claim.pop_front().line);
        end else begin
          order.push_back(rest.pop_front().line);
        end
        free--;
      end
    end
  endfunction
endclass
