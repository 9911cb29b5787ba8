// top_test_dma_base: what the top-level DMA tests share. The host programs the DMA through the
// slave port (top_dma_host_access under the unit bench's register map dma_regs, requester: the
// slave-port path); the C++ DMA model (dv/model, DmaModel, through dma_ref_model) predicts
// every completion entry and both memory images; the DMA boundary (top_dma_if) gives the
// completion events and the data-path handshakes. Areas (core view): fabric sources at
// FabSrc (never written, so the model knows them from the fabric image's fill function),
// fabric destinations in FabSlots slots from FabDst (beyond every core's program window), the
// scratchpad's region 7 above its shared word: sources in its lower half (written by the host
// first), destination slots in its upper half. A slot holds one descriptor from its push to
// its completion entry. The cluster model forgets the destination slots (the host's reads of
// them are compared with the DMA model here instead).
class top_dma_vifs;
  static virtual top_dma_if dma;
endclass

class top_dma_host_access extends dma_reg_access;
  top_host host;
  top_cfg  cfg;

  function new(top_host host, top_cfg cfg);
    super.new();
    this.host = host;
    this.cfg  = cfg;
  endfunction

  // src is ignored: every host access is the slave-port path's.
  virtual task access(logic [3:0] src, logic [11:0] offset, bit we, logic [31:0] wdata,
                      output logic [31:0] rdata, output bit err, output bit aborted);
    logic [1:0] resp;
    aborted = 1'b0;
    rdata   = '0;
    if (we) host.write32(cfg.slv_reg(dl_pkg::PageDma, offset), wdata, resp);
    else host.read32(cfg.slv_reg(dl_pkg::PageDma, offset), rdata, resp);
    err = (resp != 2'b00);
  endtask
endclass

class top_test_dma_base extends top_test_base;
  localparam logic [31:0] FabSrc = 32'h8010_0000;
  localparam int unsigned FabSrcBytes = 32'h0010_0000;
  localparam logic [31:0] FabDst = 32'h8080_0000;
  localparam int unsigned FabSlotBytes = 32'h4000;
  localparam int unsigned FabSlots = 32;
  localparam logic [11:0] RegIrqStatus = 12'h030;
  localparam logic [11:0] RegIrqEnable = 12'h034;

  virtual top_dma_if             dma;
  top_dma_host_access            acc;
  dma_regs                       regs;
  dma_ref_model                  model;
  dl_common_tb_pkg::dl_tb_report dma_rpt;
  std::semaphore                 lock;          // one staging-and-push at a time
  int unsigned                   channels;
  int unsigned                   beat_bytes;
  logic [3:0]                    src;           // the slave-port path's requester index
  // scratchpad areas (core view)
  logic [31:0]                   spm_src;
  int unsigned                   spm_src_bytes;
  logic [31:0]                   spm_dst;
  int unsigned                   spm_slot_bytes;
  int unsigned                   spm_slots;
  bit                            spm_busy[];
  bit                            fab_busy[FabSlots];
  dma_desc                       inflight[][$];
  logic [15:0]                   next_tag;
  int unsigned                   events[];
  int unsigned                   entries[];
  int unsigned                   status_count[5];
  int unsigned                   pushed;
  int unsigned                   errs_injected;
  int unsigned                   dirs[4];
  bit                            count_events;

  function new(top_cfg cfg);
    super.new(cfg);
    dma        = top_dma_vifs::dma;
    dma_rpt    = new("top_dma");
    acc        = new(env.host, cfg);
    channels   = cfg.cfg.DmaChannels;
    beat_bytes = cfg.cfg.MstDataBits / 8;
    regs       = new(acc, channels, cfg.cfg.NumClasses, dma_rpt);
    lock       = new(1);
    src        = 4'(cfg.num_cores);
    // fabric upper bits 1 (env.boot), the agent's image seed
    model      = new(channels, cfg.spm_bytes, env.mem.image.seed, beat_bytes, 1);
    spm_src        = cfg.spm_shared() + 32'd64;
    spm_src_bytes  = cfg.region_bytes / 2 - 64;
    spm_dst        = cfg.spm_shared() + 32'(cfg.region_bytes / 2);
    spm_slots      = (cfg.region_bytes >= 4096) ? 4 : 2;
    spm_slot_bytes = (cfg.region_bytes / 2) / spm_slots;
    spm_busy       = new[spm_slots];
    inflight       = new[channels];
    events         = new[channels];
    entries        = new[channels];
    count_events   = 1'b1;
    foreach (regs.ch_class[ch]) regs.ch_class[ch] = 2'($urandom_range(cfg.cfg.NumClasses - 1));
  endfunction

  // The event monitor: one pulse per completion entry.
  task event_monitor();
    forever begin
      @(negedge dma.clk_i);
      if (env.ctrl.rst_n !== 1'b1) continue;
      for (int unsigned ch = 0; ch < channels; ch++) if (dma.s_event_pulse[ch]) events[ch]++;
    end
  endtask

  // The event monitor and the channels' classes.
  task dma_start();
    fork
      event_monitor();
    join_none
    regs.setup(src);
  endtask

  // The channels' classes, the scratchpad sources written by the host (the model learns
  // them), the destination slots forgotten by the cluster model.
  task dma_setup();
    logic [1:0] resp;
    // AXI address = core address (env.boot writes the same): the DMA may run before the boot
    env.host.write32(cfg.slv_reg(dl_pkg::PageClusterCtrl, env.RegFabUpper), 32'h1, resp);
    env.expect_resp("FABRIC_UPPER write", resp, 2'b00);
    dma_start();
    // bursts of up to 16 beats of 8 bytes, none across 4 KiB (the area starts 8-byte aligned)
    for (int unsigned off = 0; off < spm_src_bytes; ) begin
      logic [63:0] data[$];
      logic [7:0]  strb[$];
      bit          aborted;
      int unsigned beats;
      logic [31:0] a;
      a     = spm_src + off;
      beats = (4096 - (a & 32'hFFF)) / 8;
      if (beats > 16) beats = 16;
      if (beats > (spm_src_bytes - off) / 8) beats = (spm_src_bytes - off) / 8;
      for (int unsigned i = 0; i < beats; i++) begin
        data.push_back({$urandom, $urandom});
        strb.push_back(8'hFF);
        model.spm_init((a + 8 * i - dl_pkg::SpmBase) / 4, data[i][31:0]);
        model.spm_init((a + 8 * i + 4 - dl_pkg::SpmBase) / 4, data[i][63:32]);
      end
      env.host.write_burst(cfg.slv_spm(a), 3, beats - 1, data, strb, resp, aborted);
      env.expect_resp("DMA source burst write", resp, 2'b00);
      off += 8 * beats;
    end
    for (int unsigned b = 0; b < spm_slots * spm_slot_bytes; b++) begin
      dl_cluster_model_spm_forget(env.host_sb.model, int'(spm_dst - dl_pkg::SpmBase + b));
    end
  endtask

  // A random descriptor for ch (1D or 2D, any alignment, from one byte, across 4 KiB where
  // the areas allow), or null when no destination slot is free.
  function dma_desc gen_desc(int unsigned ch, int unsigned max_len);
    dma_desc     d;
    int unsigned dir;
    int          slot;
    int unsigned src_area;
    int unsigned dst_area;
    int unsigned cap;
    int          free[$];
    d    = new();
    d.ch = ch;
    dir  = $urandom_range(3);  // 0 f2s, 1 s2f, 2 f2f, 3 s2s
    if (dir == 0 || dir == 3) begin
      foreach (spm_busy[i]) if (!spm_busy[i]) free.push_back(i);
    end else begin
      foreach (fab_busy[i]) if (!fab_busy[i]) free.push_back(i);
    end
    if (free.size() == 0) return null;
    slot     = free[$urandom_range(free.size() - 1)];
    src_area = (dir == 0 || dir == 2) ? FabSrcBytes : spm_src_bytes;
    dst_area = (dir == 0 || dir == 3) ? spm_slot_bytes : FabSlotBytes;
    cap      = (src_area < dst_area) ? src_area : dst_area;
    if (cap > max_len) cap = max_len;
    if ($urandom_range(2) == 0) begin
      d.rows       = $urandom_range(6, 2);
      d.len        = $urandom_range((cap / (2 * d.rows) > 0) ? cap / (2 * d.rows) : 1, 1);
      d.src_stride = d.len + $urandom_range(32);
      d.dst_stride = d.len + $urandom_range(32);
      if ((d.src_extent() > cap) || (d.dst_extent() > cap)) begin
        d.src_stride = d.len;
        d.dst_stride = d.len;
      end
    end else begin
      d.rows       = 1;
      d.src_stride = 0;
      d.dst_stride = 0;
      d.len        = ($urandom_range(2) == 0) ? $urandom_range(16, 1) : $urandom_range(cap, 1);
    end
    if (dir == 0 || dir == 2) begin
      d.src = FabSrc + $urandom_range(src_area - d.src_extent());
      // just below a 4 KiB boundary now and then
      if ($urandom_range(3) == 0) d.src = (d.src | 32'hFFF) - $urandom_range(15);
    end else begin
      d.src = spm_src + $urandom_range(src_area - d.src_extent());
    end
    if (dir == 0 || dir == 3) begin
      d.dst = spm_dst + slot * spm_slot_bytes + $urandom_range(dst_area - d.dst_extent());
      d.slot = 1000 + slot;
      spm_busy[slot] = 1'b1;
    end else begin
      d.dst = FabDst + slot * FabSlotBytes + $urandom_range(dst_area - d.dst_extent());
      d.slot = slot;
      fab_busy[slot] = 1'b1;
    end
    return d;
  endfunction

  function void free_slot(dma_desc d);
    if (d.slot >= 1000) spm_busy[d.slot-1000] = 1'b0;
    else if (d.slot >= 0) fab_busy[d.slot] = 1'b0;
    d.slot = -1;
  endfunction

  // A fabric read or write error (SLVERR or DECERR) on one beat of the descriptor's fabric side,
  // where it has one: the memory agent answers it for the rest of the run and the model knows.
  function void inject(dma_desc d);
    bit          rd;
    logic [31:0] a;
    logic [63:0] lo;
    logic [1:0]  resp;
    rd = (d.src >= dl_pkg::FabricBase) && ((d.dst < dl_pkg::FabricBase) || $urandom_range(1));
    if (!rd && (d.dst < dl_pkg::FabricBase)) return;
    a = rd ? d.src + $urandom_range(d.rows - 1) * d.src_stride + $urandom_range(d.len - 1) :
             d.dst + $urandom_range(d.rows - 1) * d.dst_stride + $urandom_range(d.len - 1);
    lo   = 64'({9'h1, a[30:0]}) & ~64'(beat_bytes - 1);
    resp = $urandom_range(1) ? 2'b10 : 2'b11;
    void'(env.mem.add_error(lo, lo + 64'(beat_bytes), resp, -1, rd, !rd));
    model.add_error(2, longint'(lo), longint'(lo) + 1, rd, !rd);
    d.fault = $sformatf("%s %s at %h", rd ? "read" : "write", (resp == 2'b10) ? "SLVERR" :
                        "DECERR", lo);
    errs_injected++;
  endfunction

  // Stages and pushes d when CH_STATUS gives a credit and the channel is not aborting (the
  // cluster model predicts such a push accepted); ok: pushed.
  task push(dma_desc d, output bit ok);
    dma_regs::ch_status_t st;
    bit                   err;
    ok = 1'b0;
    lock.get();
    regs.status(src, d.ch, st);
    if ((st.credits == 0) || st.aborting) begin
      lock.put();
      return;
    end
    d.tag = next_tag++;
    regs.stage(src, d);
    d.number     = model.push(d.ch, d);
    d.push_cycle = env.ctrl.cycle;
    inflight[d.ch].push_back(d);
    regs.push(src, d, err);
    if (err) begin
      dma_rpt.error($sformatf("push refused with %0d credits: %s", st.credits, d.sprint()));
      model.drop_last(d.ch);
      void'(inflight[d.ch].pop_back());
    end else begin
      ok = 1'b1;
      pushed++;
      dirs[(d.src >= dl_pkg::FabricBase) ? ((d.dst >= dl_pkg::FabricBase) ? 2 : 0) :
           ((d.dst >= dl_pkg::FabricBase) ? 1 : 3)]++;
    end
    lock.put();
  endtask

  // Takes the oldest completion entry of ch, if there is one, and hands it to the model; a
  // channel stopped by an error is restarted.
  task poll(int unsigned ch, output bit took);
    int          status;
    bit          region;
    logic [15:0] tag;
    dma_desc     d;
    string       msg;
    took = 1'b0;
    lock.get();
    regs.take(src, ch, status, region, tag);
    if (status != dma_regs::StatusNone) begin
      took = 1'b1;
      entries[ch]++;
      if (inflight[ch].size() == 0) begin
        dma_rpt.error($sformatf("channel %0d: entry (status %0d tag %h) with nothing in flight",
                                ch, status, tag));
      end else begin
        d            = inflight[ch].pop_front();
        d.status     = status;
        d.region     = region;
        d.done_cycle = env.ctrl.cycle;
        msg          = model.complete(ch, status, region);
        if ($test$plusargs("dma_verbose")) begin
          $display("[%0d] dma entry status %0d region %0d: %s (pushed at %0d)", env.ctrl.cycle,
                   status, region, d.sprint(), d.push_cycle);
        end
        dma_rpt.check(msg == "", {msg, " [", d.sprint(), "]"});
        dma_rpt.check(tag == d.tag, $sformatf("channel %0d: entry tag %h, oldest pushed %s", ch,
                                              tag, d.sprint()));
        if (status < 5) status_count[status]++;
        free_slot(d);
      end
      if ((status == dma_regs::StatusReadError) || (status == dma_regs::StatusWriteError)) begin
        regs.cmd(src, ch, dma_regs::CmdRestart | dma_regs::CmdClearFlags);
      end
    end
    lock.put();
  endtask

  // Waits until every descriptor of ch has its entry, polling every few cycles.
  task drain(int unsigned ch, longint limit);
    longint start;
    start = env.ctrl.cycle;
    while (inflight[ch].size() > 0) begin
      bit took;
      poll(ch, took);
      if (!took) repeat (8) @(posedge env.ctrl.clk_core_i);
      if (env.ctrl.cycle - start > limit) begin
        dma_rpt.error($sformatf("channel %0d: %0d descriptors without an entry after %0d cycles",
                                ch, inflight[ch].size(), limit));
        foreach (inflight[ch][i]) $display("  %s", inflight[ch][i].sprint());
        break;
      end
    end
  endtask

  // The DMA's end checks: every entry taken, one event per entry, the fabric image as the
  // model holds it (every byte the model wrote, every byte anyone wrote outside the cores'
  // program windows), the scratchpad
  // destination slots read back through the host.
  task dma_check_end();
    int unsigned fab_checked;
    int unsigned spm_checked;
    int unsigned n;
    bit          seen[logic [63:0]];
    repeat (20) @(posedge env.ctrl.clk_core_i);
    for (int unsigned ch = 0; ch < channels; ch++) begin
      dma_rpt.check(inflight[ch].size() == 0, $sformatf("channel %0d: %0d without an entry", ch,
                                                        inflight[ch].size()));
      if (count_events) begin
        dma_rpt.check(events[ch] == entries[ch],
                      $sformatf("channel %0d: %0d completion events for %0d entries", ch,
                                events[ch], entries[ch]));
      end
    end
    fab_checked = 0;
    n = model.fabric_snapshot();
    for (int i = 0; i < int'(n); i++) seen[64'(model.fabric_snapshot_addr(i))] = 1'b1;
    // every byte written outside the cores' program windows: the DMA's, or a stray write
    foreach (env.mem.image.mem[a]) begin
      if ((a < 64'(dl_pkg::FabricBase)) ||
          (a >= 64'(dl_pkg::FabricBase) + 64'(32'h1_0000 * cfg.num_cores))) begin
        seen[a] = 1'b1;
      end
    end
    foreach (seen[a]) begin
      byte unsigned want;
      if (!model.fabric_byte(longint'(a), want)) continue;
      fab_checked++;
      if ($test$plusargs("dma_verbose") && (env.mem.image.read_byte(a) != want)) begin
        $display("fabric mismatch %h: %h model %h", a, env.mem.image.read_byte(a), want);
      end
      dma_rpt.check(env.mem.image.read_byte(a) == want,
                    $sformatf("fabric byte %h: %h, the DMA model holds %h", a,
                              env.mem.image.read_byte(a), want));
    end
    spm_checked = 0;
    for (int unsigned off = 0; off < spm_slots * spm_slot_bytes; off += 128) begin
      logic [63:0] data[$];
      logic [1:0]  resp[$];
      bit          aborted;
      env.host.read_burst(cfg.slv_spm(spm_dst + off), 3, 15, data, resp, aborted);
      foreach (data[i]) begin
        for (int b = 0; b < 8; b++) begin
          byte unsigned want;
          int unsigned  o;
          o = spm_dst - dl_pkg::SpmBase + off + 8 * i + b;
          if (!model.spm_byte(o, want)) continue;
          spm_checked++;
          dma_rpt.check(data[i][8*b+:8] == want,
                        $sformatf("scratchpad byte %h: %h, the DMA model holds %h",
                                  dl_pkg::SpmBase + o, data[i][8*b+:8], want));
        end
      end
    end
    $display("%s", $sformatf({"dma: %0d descriptors (f2s %0d s2f %0d f2f %0d s2s %0d), ",
                              "entries OK %0d ",
              "READ_ERROR %0d WRITE_ERROR %0d ABORTED %0d, %0d errors injected; %0d fabric and ",
              "%0d scratchpad bytes compared"}, pushed, dirs[0], dirs[1], dirs[2], dirs[3],
             status_count[1], status_count[2], status_count[3], status_count[4], errs_injected,
             fab_checked, spm_checked));
    dma_rpt.check(fab_checked + spm_checked > 0, "no DMA destination byte compared");
  endtask
endclass
