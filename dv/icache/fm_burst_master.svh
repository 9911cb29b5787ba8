// fm_burst_master: one burst source of the fabric master (the refill or a DMA channel), as an AXI
// manager on a dl_axi_if. Driver: INCR bursts of up to 16 beats that do not cross 4 KiB, local
// IDs 0-7, random (ignored) AxQOS; reads from the source's read window (never written), DMA
// writes to fresh addresses of its write window with random strobes; W beats in AW order, from
// the cycle the AW is presented; the refill takes R at once, a DMA channel takes R and B with
// random ready. Monitor and scoreboard: every R and B carries the local ID of an outstanding
// burst and comes in request order per ID, RLAST on the last beat, read data from the image,
// response SLVERR/DECERR exactly where the memory answers an error; grant cycles and waits are
// reported for the regulator and counter models.
class fm_burst_master;
  typedef struct {
    bit          is_write;
    logic [2:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
    logic [127:0] data[$];
    logic [15:0] strb[$];
    logic [1:0]  resp[$];
    int unsigned beat;
    longint      first_valid;
  } burst_t;

  // a grant seen at the last edge
  typedef struct {
    bit          is_write;
    int unsigned beats;
    longint      wait_cycles;
    logic [63:0] addr;
    logic [2:0]  id;
  } grant_t;

  virtual dl_axi_if  vif;
  fm_cfg             cfg;
  int unsigned       b;          // burst-source number: 0 refill, 1 + c DMA channel c
  dl_axi_agent_pkg::dl_axi_mem_agent mem;
  dl_common_tb_pkg::dl_tb_report rpt;
  bit                enabled;
  int                trace = -1;
  bit                reads_only;
  int unsigned       fixed_len;  // 0: random length; else len + 1
  int unsigned       burst_pct;
  int unsigned       w_valid_pct;

  burst_t            ar_cur;
  bit                ar_on;
  burst_t            aw_cur;
  bit                aw_on;
  burst_t            w_list[$];  // bursts whose W beats are still to send, in AW order
  int unsigned       w_beat;
  bit                w_on;
  burst_t            rd_open[8][$];
  burst_t            wr_open[8][$];
  int unsigned       reads_open;
  int unsigned       writes_open;
  logic [63:0]       wr_ptr;
  byte unsigned      expect_mem[logic [63:0]];   // bytes written with OKAY
  bit                unknown_mem[logic [63:0]];  // bytes of writes cut by a reset
  grant_t            grants[$];
  bit                ar_waiting;                 // valid and not ready at the last edge
  bit                aw_waiting;
  bit                aw_requested;               // valid at the last edge, granted or not
  int unsigned       ar_wait_beats;
  int unsigned       aw_wait_beats;

  // statistics
  int unsigned       reads;
  int unsigned       writes;
  int unsigned       r_beats;
  int unsigned       err_rsps;
  longint            max_wait;
  longint            last_progress;

  function new(virtual dl_axi_if vif, fm_cfg cfg, int unsigned b,
               dl_axi_agent_pkg::dl_axi_mem_agent mem, dl_common_tb_pkg::dl_tb_report rpt);
    this.vif        = vif;
    this.cfg        = cfg;
    this.b          = b;
    this.mem        = mem;
    this.rpt        = rpt;
    this.enabled    = 1'b1;
    this.reads_only = (b == 0);
    this.burst_pct  = cfg.burst_pct;
    this.w_valid_pct = 80;
    wr_ptr          = cfg.burst_base(b) + 64'h0080_0000;
    void'($value$plusargs("trace_src=%d", trace));
  endfunction

  function void reset();
    foreach (rd_open[i]) begin
      rd_open[i].delete();
    end
    foreach (wr_open[i]) begin
      foreach (wr_open[i][k]) begin
        forget(wr_open[i][k]);
      end
      wr_open[i].delete();
    end
    foreach (w_list[k]) begin
      forget(w_list[k]);
    end
    if (aw_on) begin
      forget(aw_cur);
    end
    w_list.delete();
    ar_on       = 1'b0;
    aw_on       = 1'b0;
    w_on        = 1'b0;
    w_beat      = 0;
    reads_open  = 0;
    writes_open = 0;
    grants.delete();
    idle_outputs();
  endfunction

  // A write cut by a reset may or may not have reached the memory.
  function void forget(burst_t w);
    for (int unsigned i = 0; i <= w.len; i++) begin
      for (int unsigned k = 0; k < cfg.beat_bytes; k++) begin
        logic [63:0] a;
        a = w.addr + 64'(i * cfg.beat_bytes + k);
        expect_mem.delete(a);
        unknown_mem[a] = 1'b1;
      end
    end
  endfunction

  function void idle_outputs();
    vif.ar_valid = 1'b0;
    vif.aw_valid = 1'b0;
    vif.w_valid  = 1'b0;
    vif.r_ready  = 1'b0;
    vif.b_ready  = 1'b0;
  endfunction

  function logic [1:0] err_at(logic [63:0] a, bit is_write);
    dl_axi_agent_pkg::dl_axi_err_region r;
    r = mem.drv.region_at(a, is_write);
    return (r == null) ? 2'b00 : r.resp;
  endfunction

  function burst_t new_burst(bit is_write, longint t);
    burst_t      n;
    int unsigned beats;
    int unsigned page_beats;
    int unsigned start;
    n.is_write    = is_write;
    n.id          = 3'($urandom_range(7));
    n.len         = (fixed_len > 0) ? 8'(fixed_len - 1) : 8'($urandom_range(cfg.max_len));
    n.cache       = 4'($urandom);
    n.prot        = 3'($urandom);
    n.qos         = 4'($urandom);
    n.beat        = 0;
    n.first_valid = t;
    beats         = int'(n.len) + 1;
    page_beats    = 4096 / cfg.beat_bytes;
    if (!is_write) begin
      start  = $urandom_range(page_beats - beats);
      n.addr = cfg.burst_base(b) + 64'h1000 * 64'($urandom_range(15)) +
               64'(start * cfg.beat_bytes);
      for (int unsigned i = 0; i < beats; i++) begin
        n.resp.push_back(err_at(n.addr + 64'(i * cfg.beat_bytes), 1'b0));
      end
    end else begin
      if ((wr_ptr[11:0] + beats * cfg.beat_bytes) > 4096) begin
        wr_ptr = {wr_ptr[63:12] + 1'b1, 12'd0};
      end
      n.addr = wr_ptr;
      wr_ptr = wr_ptr + 64'(beats * cfg.beat_bytes);
      n.resp.push_back(2'b00);
      for (int unsigned i = 0; i < beats; i++) begin
        logic [15:0] s;
        s = ($urandom_range(3) == 0) ? 16'($urandom) : '1;
        n.data.push_back({$urandom, $urandom, $urandom, $urandom});
        n.strb.push_back(s & 16'((32'd1 << cfg.beat_bytes) - 1));
        if (err_at(n.addr + 64'(i * cfg.beat_bytes), 1'b1) != 2'b00) begin
          n.resp[0] = err_at(n.addr + 64'(i * cfg.beat_bytes), 1'b1);
        end
      end
    end
    return n;
  endfunction

  // Transfers at the edge of cycle t.
  function void observe(longint t);
    grants.delete();
    ar_waiting = vif.s_ar_valid && !vif.s_ar_ready;
    aw_waiting = vif.s_aw_valid && !vif.s_aw_ready;
    aw_requested = vif.s_aw_valid;
    ar_wait_beats = int'(vif.s_ar_len) + 1;
    aw_wait_beats = int'(vif.s_aw_len) + 1;
    if (vif.s_ar_valid && vif.s_ar_ready) begin
      grant_t g;
      g.is_write    = 1'b0;
      g.beats       = ar_cur.len + 1;
      g.wait_cycles = t - ar_cur.first_valid;
      g.addr        = ar_cur.addr;
      g.id          = ar_cur.id;
      grants.push_back(g);
      max_wait = (g.wait_cycles > max_wait) ? g.wait_cycles : max_wait;
      rd_open[ar_cur.id].push_back(ar_cur);
      reads_open++;
      reads++;
      ar_on = 1'b0;
      last_progress = t;
    end
    if (vif.s_aw_valid && vif.s_aw_ready) begin
      grant_t g;
      g.is_write    = 1'b1;
      g.beats       = aw_cur.len + 1;
      g.wait_cycles = t - aw_cur.first_valid;
      g.addr        = aw_cur.addr;
      g.id          = aw_cur.id;
      grants.push_back(g);
      max_wait = (g.wait_cycles > max_wait) ? g.wait_cycles : max_wait;
      wr_open[aw_cur.id].push_back(aw_cur);
      writes_open++;
      writes++;
      aw_on = 1'b0;
      last_progress = t;
    end
    if ((trace == int'(b)) && vif.s_aw_valid && vif.s_aw_ready) begin
      $display("[%0d] source %0d AW id %0d addr %h len %0d", t, b, vif.s_aw_id, vif.s_aw_addr,
               vif.s_aw_len);
    end
    if ((trace == int'(b)) && vif.s_w_valid && vif.s_w_ready) begin
      $display("[%0d] source %0d W beat %0d last %0d (list %0d)", t, b, w_beat, vif.s_w_last,
               w_list.size());
    end
    if (vif.s_w_valid && vif.s_w_ready) begin
      w_beat++;
      if (w_beat == w_list[0].len + 1) begin
        void'(w_list.pop_front());
        w_beat = 0;
      end
    end
    if (vif.s_r_valid && vif.s_r_ready) begin
      int unsigned id;
      id = int'(vif.s_r_id);
      r_beats++;
      last_progress = t;
      if ((id > 7) || (rd_open[id].size() == 0)) begin
        rpt.error($sformatf("source %0d: R beat for local ID %0d with no read open", b, id));
      end else begin
        logic [63:0]  a;
        logic [1:0]   want;
        logic [127:0] data;
        logic [127:0] mask;
        a    = rd_open[id][0].addr + 64'(rd_open[id][0].beat * cfg.beat_bytes);
        want = rd_open[id][0].resp[rd_open[id][0].beat];
        mask = (cfg.beat_bytes == 16) ? '1 : {64'd0, 64'hFFFF_FFFF_FFFF_FFFF};
        data = mem.image.read(a, cfg.beat_bytes);
        rpt.check(vif.s_r_resp == want,
                  $sformatf("source %0d ID %0d beat %0d of %h: resp %0d, expected %0d", b, id,
                            rd_open[id][0].beat, rd_open[id][0].addr, vif.s_r_resp, want));
        if ((want == 2'b00) && (vif.s_r_resp == 2'b00)) begin
          rpt.check((vif.s_r_data & mask) == data,
                    $sformatf("source %0d ID %0d beat %0d of %h: data %h, expected %h", b, id,
                              rd_open[id][0].beat, rd_open[id][0].addr, vif.s_r_data & mask,
                              data));
        end
        if (vif.s_r_resp != 2'b00) begin
          err_rsps++;
        end
        rpt.check(vif.s_r_last == (rd_open[id][0].beat == rd_open[id][0].len),
                  $sformatf("source %0d ID %0d: RLAST %0d on beat %0d of %0d", b, id,
                            vif.s_r_last, rd_open[id][0].beat, rd_open[id][0].len + 1));
        rd_open[id][0].beat++;
        if (rd_open[id][0].beat > rd_open[id][0].len) begin
          void'(rd_open[id].pop_front());
          reads_open--;
        end
      end
    end
    if (vif.s_b_valid && vif.s_b_ready) begin
      int unsigned id;
      id = int'(vif.s_b_id);
      last_progress = t;
      if ((id > 7) || (wr_open[id].size() == 0)) begin
        rpt.error($sformatf("source %0d: B for local ID %0d with no write open", b, id));
      end else begin
        burst_t w;
        w = wr_open[id].pop_front();
        writes_open--;
        rpt.check(vif.s_b_resp == w.resp[0],
                  $sformatf("source %0d ID %0d write %h: bresp %0d, expected %0d", b, id,
                            w.addr, vif.s_b_resp, w.resp[0]));
        if (vif.s_b_resp != 2'b00) begin
          err_rsps++;
        end
        if (w.resp[0] == 2'b00) begin
          for (int unsigned i = 0; i <= w.len; i++) begin
            for (int unsigned k = 0; k < cfg.beat_bytes; k++) begin
              if (w.strb[i][k]) begin
                expect_mem[w.addr + 64'(i * cfg.beat_bytes + k)] = w.data[i][8*k+:8];
              end
            end
          end
        end
      end
    end
  endfunction

  function void drive(longint t);
    if (!ar_on && enabled && (reads_open < cfg.max_open) && ($urandom_range(99) < burst_pct) &&
        (reads_only || ($urandom_range(99) >= cfg.write_pct))) begin
      ar_cur = new_burst(1'b0, t + 1);
      ar_on  = 1'b1;
    end
    if (!aw_on && enabled && !reads_only && (writes_open + w_list.size() < cfg.max_open) &&
        ($urandom_range(99) < burst_pct) && ($urandom_range(99) < cfg.write_pct)) begin
      aw_cur = new_burst(1'b1, t + 1);
      aw_on  = 1'b1;
      w_list.push_back(aw_cur);
    end
    vif.ar_valid = ar_on;
    vif.ar_id    = ar_cur.id;
    vif.ar_addr  = ar_cur.addr;
    vif.ar_len   = ar_cur.len;
    vif.ar_size  = 3'($clog2(cfg.beat_bytes));
    vif.ar_burst = 2'b01;
    vif.ar_cache = ar_cur.cache;
    vif.ar_prot  = ar_cur.prot;
    vif.ar_qos   = ar_cur.qos;
    vif.aw_valid = aw_on;
    vif.aw_id    = aw_cur.id;
    vif.aw_addr  = aw_cur.addr;
    vif.aw_len   = aw_cur.len;
    vif.aw_size  = 3'($clog2(cfg.beat_bytes));
    vif.aw_burst = 2'b01;
    vif.aw_cache = aw_cur.cache;
    vif.aw_prot  = aw_cur.prot;
    vif.aw_qos   = aw_cur.qos;
    // W: the next beat in AW order; a presented beat holds until ready
    if (!(vif.s_w_valid && !vif.s_w_ready && w_on)) begin
      w_on = (w_list.size() > 0) && ($urandom_range(99) < w_valid_pct);
    end
    if (w_on && (w_list.size() > 0)) begin
      vif.w_valid = 1'b1;
      vif.w_data  = w_list[0].data[w_beat];
      vif.w_strb  = w_list[0].strb[w_beat];
      vif.w_last  = (w_beat == w_list[0].len);
    end else begin
      w_on        = 1'b0;
      vif.w_valid = 1'b0;
    end
    vif.r_ready = (b == 0) || ($urandom_range(99) < cfg.rsp_ready_pct);
    vif.b_ready = (b == 0) || ($urandom_range(99) < cfg.rsp_ready_pct);
  endfunction

  function bit idle();
    return !ar_on && !aw_on && (w_list.size() == 0) && (reads_open == 0) && (writes_open == 0);
  endfunction

  // The write window holds exactly what the OKAY writes put there.
  function void check_memory();
    int unsigned n;
    n = 0;
    foreach (expect_mem[a]) begin
      rpt.check(mem.image.read_byte(a) == expect_mem[a],
                $sformatf("source %0d: memory byte %h is %h, written %h", b, a,
                          mem.image.read_byte(a), expect_mem[a]));
      n++;
    end
    for (logic [63:0] a = cfg.burst_base(b) + 64'h0080_0000; a < wr_ptr; a++) begin
      if (!expect_mem.exists(a) && !unknown_mem.exists(a)) begin
        rpt.check(!mem.image.mem.exists(a),
                  $sformatf("source %0d: memory byte %h written without an OKAY write", b, a));
      end
    end
  endfunction
endclass
