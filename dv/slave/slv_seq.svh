// slv_seq: random burst generator of the slave-port tests. Draws scratchpad bursts (INCR, any
// length up to max_len, any AxSIZE, narrow and unaligned starts, WSTRB patterns), register bursts
// (present pages, some offsets that answer err), holes (DECERR: past the scratchpad, past the
// peripheral range, pages without a target, the alias page, with any burst type) and SLVERR
// bursts (FIXED, WRAP, reserved, AxSIZE above 3), random IDs, AxQOS and undecoded address bits
// 39:24; with push_pct, bursts to the work-queue push page (mostly full-strobe 64-bit writes,
// some narrow, unaligned or with missing strobes, some reads). Bursts cross a 4 KiB boundary
// only when drawn to (cross_pct: scratchpad, register, push-page and hole bursts that cross it,
// some that end exactly at it). A listener of the agent, it keeps the
// 8-byte granules of open
// bursts so that a read never overlaps an open write or a write an open read: every expected
// read value is then the image after all earlier writes.
class slv_seq extends dl_axi_master_pkg::dl_axi_master_listener;
  typedef dl_axi_master_pkg::dl_axi_master_txn txn_t;

  slv_cfg      tcfg;
  slv_ref      rf;
  int unsigned busy_w[int unsigned];   // granule -> open writes
  int unsigned busy_r[int unsigned];
  int unsigned retries;

  function new(slv_cfg tcfg, slv_ref rf);
    this.tcfg = tcfg;
    this.rf   = rf;
  endfunction

  function bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Granules a burst may touch (scratchpad and register bursts only).
  function void granules(txn_t t, ref int unsigned g[$]);
    slv_ref::kind_e k;
    k = rf.kind(t);
    g.delete();
    if ((k != slv_ref::KindSpm) && (k != slv_ref::KindReg)) begin
      return;
    end
    for (int unsigned i = 0; i < t.beats(); i++) begin
      g.push_back(slv_ref::window_off(t.beat_addr(i)) >> 3);
    end
  endfunction

  function bit conflicts(txn_t t);
    int unsigned g[$];
    granules(t, g);
    foreach (g[i]) begin
      if (t.is_write ? busy_r.exists(g[i]) : busy_w.exists(g[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void claim(txn_t t);
    int unsigned g[$];
    granules(t, g);
    foreach (g[i]) begin
      if (t.is_write) busy_w[g[i]] = busy_w.exists(g[i]) ? busy_w[g[i]] + 1 : 1;
      else busy_r[g[i]] = busy_r.exists(g[i]) ? busy_r[g[i]] + 1 : 1;
    end
  endfunction

  function void release_granules(txn_t t);
    int unsigned g[$];
    granules(t, g);
    foreach (g[i]) begin
      if (t.is_write) begin
        if (--busy_w[g[i]] == 0) busy_w.delete(g[i]);
      end else begin
        if (--busy_r[g[i]] == 0) busy_r.delete(g[i]);
      end
    end
  endfunction

  virtual function void completed(txn_t t);
    release_granules(t);
  endfunction

  virtual function void aborted(txn_t t);
    release_granules(t);
  endfunction

  // Longest len that keeps the burst inside its 4 KiB page.
  static function int unsigned fit_len(int unsigned off, int unsigned size, int unsigned len);
    int unsigned first;
    int unsigned room;
    first = off & ~((1 << size) - 1);
    room  = ((first | 12'hFFF) + 1 - first) >> size;   // beats from the first to the page end
    return (len + 1 > room) ? room - 1 : len;
  endfunction

  function int unsigned pick_size();
    int unsigned r;
    r = $urandom_range(99);
    return (r < 50) ? 3 : (r < 70) ? 2 : (r < 85) ? 1 : 0;
  endfunction

  function int unsigned pick_len(int unsigned max_len);
    int unsigned r;
    r = $urandom_range(99);
    if (r < 15) return 0;
    if (r < 15 + tcfg.long_pct) return $urandom_range(max_len, (max_len > 16) ? 16 : max_len);
    if (r < 75) return $urandom_range((max_len < 7) ? max_len : 7, 1);
    return $urandom_range((max_len < 15) ? max_len : 15, 0);
  endfunction

  function void fill_data(txn_t t);
    int unsigned r;
    logic [7:0]  m;
    t.wdata.delete();
    t.wstrb.delete();
    if (!t.is_write) return;
    r = $urandom_range(99);   // strobe pattern of the burst
    for (int unsigned i = 0; i < t.beats(); i++) begin
      t.wdata.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      // strobes only inside the beat's byte lanes, as AXI requires
      m = (t.size > 3) ? 8'hFF : slv_ref::beat_mask(t, i, 1'b1);
      if (r < 60) begin
        // full
      end else if (r < 90) begin
        m &= 8'($urandom());
      end else if (chance(50)) begin
        m = '0;
      end else begin
        m &= 8'($urandom());
      end
      t.wstrb.push_back(16'(m));
    end
  endfunction

  function txn_t base_txn(bit is_write);
    txn_t t;
    t          = new();
    t.is_write = is_write;
    t.id       = $urandom_range(15);
    t.qos      = 4'($urandom());
    t.burst    = 2'b01;
    return t;
  endfunction

  function logic [63:0] with_upper(int unsigned off);
    logic [63:0] a;
    a = {24'h0, 16'($urandom()), 24'(off)};
    return chance(50) ? {40'h0, 24'(off)} : a;
  endfunction

  function txn_t gen_spm(bit is_write);
    txn_t        t;
    int unsigned off;
    t      = base_txn(is_write);
    t.size = pick_size();
    off    = tcfg.spm_base + $urandom_range(tcfg.spm_span - 1);
    if (chance(50)) off &= ~((1 << t.size) - 1);
    t.len  = fit_len(off, t.size, pick_len(tcfg.max_len));
    t.addr = with_upper(off);
    fill_data(t);
    return t;
  endfunction

  function txn_t gen_reg(bit is_write);
    txn_t        t;
    int unsigned off;
    int unsigned page;
    do begin
      page = $urandom_range(15);
    end while (!rf.page_present[page] || (page == 15));
    t      = base_txn(is_write);
    t.size = chance(80) ? (chance(50) ? 3 : 2) : $urandom_range(1, 0);
    off    = 32'h20_0000 | (page << 12) | (chance(25) ? $urandom_range(12'hFFF, 12'hF00)
                                                      : $urandom_range(12'h0FF));
    if (chance(70)) off &= ~((1 << t.size) - 1);
    t.len  = fit_len(off, t.size, $urandom_range(3));
    t.addr = with_upper(off);
    fill_data(t);
    return t;
  endfunction

  function txn_t gen_hole(bit is_write);
    txn_t        t;
    int unsigned off;
    int unsigned r;
    int unsigned spm;
    spm = dl_pkg::dl_spm_bytes(tcfg.cfg);
    r   = $urandom_range(4);
    case (r)
      0: off = $urandom_range(32'h1F_FFFF, spm);                    // past the scratchpad
      1: off = $urandom_range(32'hFF_FFFF, 32'h30_0000);            // past the peripherals
      2: off = 32'h20_0000 | ($urandom_range(255, 16) << 12) | $urandom_range(12'hFFF);
      3: begin                                                      // page without a target
        do begin
          off = $urandom_range(14);
        end while (rf.page_present[off]);
        off = 32'h20_0000 | (off << 12) | $urandom_range(12'hFFF);
      end
      default: off = 32'h20_F000 | $urandom_range(12'hFFF);         // the per-core alias page
    endcase
    t      = base_txn(is_write);
    t.size = $urandom_range(3);
    t.len  = fit_len(off, t.size, pick_len(31));
    t.addr = with_upper(off);
    if (chance(25)) t.burst = 2'($urandom_range(3));   // holes take precedence over the type
    if (t.burst == 2'b10) begin
      t.len  = (1 << $urandom_range(4, 1)) - 1;
      t.addr &= ~64'((1 << t.size) - 1);
    end
    fill_data(t);
    return t;
  endfunction

  function txn_t gen_type_err(bit is_write);
    txn_t t;
    t = chance(70) ? gen_spm(is_write) : gen_reg(is_write);
    case ($urandom_range(3))
      0: begin
        t.burst = 2'b00;                                  // FIXED
        t.len   = $urandom_range(15);
      end
      1: begin
        t.burst = 2'b10;                                  // WRAP, legal length and alignment
        t.len   = (1 << $urandom_range(4, 1)) - 1;
        t.addr &= ~64'((1 << t.size) - 1);
      end
      2: begin
        t.burst = 2'b11;                                  // reserved
        t.len   = $urandom_range(15);
      end
      default: begin
        t.size  = $urandom_range(7, 4);                   // wider than the bus
        t.len   = $urandom_range(3);
        t.addr &= ~64'hFFF;
      end
    endcase
    fill_data(t);
    return t;
  endfunction

  // A burst that starts near the end of a 4 KiB page of the scratchpad, of a register page or
  // of a hole: mostly one that crosses into the next page (SLVERR, or DECERR for a hole), else
  // one that ends exactly at the boundary (an ordinary burst).
  function txn_t gen_cross(bit is_write);
    txn_t        t;
    int unsigned off;
    int unsigned first;
    int unsigned room;
    int unsigned spm;
    int unsigned page;
    spm = dl_pkg::dl_spm_bytes(tcfg.cfg);
    t   = base_txn(is_write);
    t.size = pick_size();
    case ($urandom_range(9))
      0, 1, 2, 3: off = $urandom_range(spm / 4096 - 1) << 12;
      4: off = 32'h20_0000 | (int'(dl_pkg::PageWqPush) << 12);   // the push page
      5, 6, 7: begin
        do begin
          page = $urandom_range(14);
        end while (!rf.page_present[page]);
        off = 32'h20_0000 | (page << 12);
      end
      default: off = 32'h20_0000 | ($urandom_range(255, 16) << 12);   // a hole
    endcase
    // the first beat 1 to 64 bytes before the page end, aligned or not
    off   = off | (12'hFFF - 12'($urandom_range(63)));
    if (chance(50)) off &= ~((1 << t.size) - 1);
    first = off & ~((1 << t.size) - 1);
    room  = (4096 - (first & 12'hFFF)) >> t.size;   // beats up to the page end, 1 to 64
    if (chance(20)) begin
      t.len = room - 1;                             // ends exactly at the boundary
    end else begin
      t.len = room + $urandom_range(chance(70) ? 3 : 255 - room, 0);
    end
    t.addr = with_upper(off);
    fill_data(t);
    return t;
  endfunction

  // A burst to the work-queue push page: mostly writes of full-strobe aligned 64-bit beats that
  // may run across the queues' windows.
  function txn_t gen_push();
    txn_t        t;
    int unsigned off;
    t      = base_txn(chance(90));
    off    = 32'h20_0000 | (int'(dl_pkg::PageWqPush) << 12) | $urandom_range(12'hFFF);
    if (chance(85)) begin
      t.size = 3;
      off &= ~7;
    end else begin
      t.size = pick_size();
    end
    t.len  = fit_len(off, t.size, pick_len(31));
    t.addr = with_upper(off);
    fill_data(t);
    return t;
  endfunction

  // A random burst that does not conflict with open ones, or null after a few tries.
  function txn_t next();
    txn_t        t;
    bit          is_write;
    int unsigned r;
    for (int unsigned tries = 0; tries < 8; tries++) begin
      is_write = chance(tcfg.write_pct);
      r        = $urandom_range(99);
      if (chance(tcfg.cross_pct)) t = gen_cross(is_write);
      else if (chance(tcfg.push_pct)) t = gen_push();
      else if (r < tcfg.hole_pct) t = gen_hole(is_write);
      else if (r < tcfg.hole_pct + tcfg.type_pct) t = gen_type_err(is_write);
      else if (r < tcfg.hole_pct + tcfg.type_pct + tcfg.reg_pct) t = gen_reg(is_write);
      else t = gen_spm(is_write);
      if (!conflicts(t)) begin
        claim(t);
        return t;
      end
      retries++;
    end
    return null;
  endfunction

  // A full-strobe INCR burst of 64-bit beats at off (fill and read-back phases).
  function txn_t linear(bit is_write, int unsigned off, int unsigned len, int unsigned id);
    txn_t t;
    t      = base_txn(is_write);
    t.id   = id;
    t.size = 3;
    t.len  = len;
    t.addr = {40'h0, 24'(off)};
    t.wdata.delete();
    t.wstrb.delete();
    if (is_write) begin
      for (int unsigned i = 0; i <= len; i++) begin
        t.wdata.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
        t.wstrb.push_back(16'hFF);
      end
    end
    claim(t);
    return t;
  endfunction
endclass
