// dma_env: the DMA unit test environment. One AXI memory agent per channel's burst source, all
// on one memory image (latency, backpressure, reordering across IDs, beat interleaving, SLVERR
// and DECERR regions); the scratchpad port model on the DMA word ports (random grant delays,
// one-cycle responses, error words); the register driver on the DMA page (dma_regs gives it the
// register map); the C++ model over DPI. It generates descriptors (1D and 2D, any alignment,
// lengths from one byte, 4 KiB crossings, all four directions, illegal rows), stages them in
// each channel thread's own requester's staging registers, pushes them on every channel at
// once where CH_STATUS gives a credit, takes every completion entry (status, REGION, tag) and
// hands it to the model, restarts a channel stopped by an error; it injects errors, aborts and
// resets under traffic; at the end it compares both memory images and the completion events.
//
// Address layout (core view): fabric sources in [FabSrc, FabSrc + FabSrcBytes), read only;
// fabric destinations in FabDstSlots slots of FabSlotBytes from FabDst; the scratchpad's lower
// half holds sources, its upper half SpmDstSlots destination slots. A slot holds one
// descriptor's destination from its push to its status, so no two descriptors in flight write
// the same byte and no source byte is written while it may be read.
class dma_env;
  localparam logic [31:0] FabSrc = 32'h8010_0000;
  localparam int unsigned FabSrcBytes = 32'h0010_0000;
  localparam logic [31:0] FabDst = 32'h8080_0000;
  localparam int unsigned FabSlotBytes = 32'h4000;
  localparam int unsigned FabDstSlots = 64;
  // the fabric's last 64 KiB, where rows step out of the fabric region (address wrap)
  localparam logic [31:0] FabTop = 32'hFFFF_0000;

  dma_cfg                            cfg;
  virtual dma_ctrl_if                ctrl;
  dl_axi_agent_pkg::dl_axi_mem_cfg   axi_cfg[$];
  dl_axi_agent_pkg::dl_axi_mem_agent mem[$];
  dl_axi_agent_pkg::dl_axi_mem_image image;
  dma_axi_rules                      rules[$];
  dma_spm_port_model                 spm;
  dma_reg_driver                     reg_drv;
  dma_regs                           regs;
  dma_ref_model                      model;
  dl_common_tb_pkg::dl_tb_report     rpt;        // test flow
  dl_common_tb_pkg::dl_tb_report     model_rpt;  // statuses and images against the model
  dl_common_tb_pkg::dl_tb_report     axi_rpt;    // AXI rules of the burst sources (agents)
  dl_common_tb_pkg::dl_tb_report     spm_rpt;    // scratchpad port rules
  dl_common_tb_pkg::dl_tb_report     reg_rpt;    // register port rules

  // destination slots: free flags
  bit          fab_slot_busy[FabDstSlots];
  bit          spm_slot_busy[];
  int unsigned spm_slot_bytes;
  int unsigned src_part;  // bytes of the scratchpad's lower half per channel (its sources)
  bit          fab_top_busy;
  // per channel: descriptors pushed, status not yet read (push order)
  dma_desc     inflight[][$];
  // serializes a model update with the register access it stands for
  semaphore    push_lock;
  // reset under traffic
  int unsigned epoch;
  bit          in_reset;
  bit          auto_restart = 1'b1;  // restart a channel stopped by an error after its entry
  bit          irq_changing;         // a test changes the interrupt enables
  // statistics
  int unsigned pushed;
  int unsigned done;
  int unsigned status_count[5];
  int unsigned regions;
  int unsigned restarts;
  int unsigned credit_waits;
  int unsigned status_checks;
  logic [15:0] next_tag;
  int unsigned events[];
  int unsigned statuses_since_reset[];
  int unsigned aborts;
  int unsigned resets;
  int unsigned errs_injected;
  int unsigned dirs[4];
  int unsigned descs_2d;
  int unsigned crossings;
  int unsigned downs;
  // functional coverage of the descriptors pushed: source and destination offset in a beat
  bit          align_hit[16][16];
  int unsigned short_descs;
  int unsigned fast_refused;          // pushes of push_fast refused (ABORTING)
  dma_desc     staged[logic [3:0]];   // last staged descriptor per requester (push_fast)
  longint      w_first = -1;  // first and last cycle with a W beat on channel 0
  longint      w_last;

  function new(dma_cfg cfg, virtual dma_ctrl_if ctrl, virtual dma_spm_if spm_vif,
               virtual dma_reg_if reg_vif);
    this.cfg  = cfg;
    this.ctrl = ctrl;
    rpt       = new("dma");
    model_rpt = new("dma_model");
    axi_rpt   = new("dma_axi");
    spm_rpt   = new("dma_spm_port");
    reg_rpt   = new("dma_reg_port");
    push_lock = new(1);
    void'($urandom(cfg.seed));
    cfg.upper_bits = 9'($urandom);
    image = new(cfg.seed);
    for (int unsigned ch = 0; ch < cfg.channels; ch++) begin
      dl_axi_agent_pkg::dl_axi_mem_cfg c;
      c = new($sformatf("dma_axi%0d", ch));
      c.data_bytes     = cfg.beat_bytes;
      c.id_bits        = dl_pkg::FabSrcIdBits;
      c.addr_bits      = cfg.cfg.AxiAddrBits;
      c.max_len        = cfg.cfg.MaxBurstBeats - 1;
      c.reorder        = cfg.reorder;
      c.interleave_pct = cfg.interleave_pct;
      c.set_backpressure(cfg.ready_pct, cfg.gap_pct);
      c.set_latency(cfg.lat_min, cfg.lat_max);
      axi_cfg.push_back(c);
      begin
        dl_axi_agent_pkg::dl_axi_mem_agent a;
        a = new(dma_vifs::axi[ch], c, image);
        mem.push_back(a);
      end
      mem[ch].rpt = axi_rpt;
      mem[ch].mon.rpt = axi_rpt;
      mem[ch].drv.rpt = axi_rpt;
      begin
        dma_axi_rules r;
        r = new(dma_vifs::axi[ch], ch, cfg.beat_bytes, cfg.bursts, axi_rpt);
        rules.push_back(r);
      end
    end
    spm = new(spm_vif, cfg.word_ports, cfg.spm_bytes, spm_rpt);
    spm.gnt_pct = cfg.spm_gnt_pct;
    reg_drv = new(reg_vif, reg_rpt);
    reg_drv.rsp_ready_pct = cfg.reg_rsp_ready_pct;
    regs = new(reg_drv, cfg.channels, cfg.cfg.NumClasses, rpt);
    begin
      logic [1:0] common;
      common = 2'($urandom_range(cfg.cfg.NumClasses - 1));
      foreach (regs.ch_class[ch]) begin
        regs.ch_class[ch]    = cfg.same_class ? common :
                               2'($urandom_range(cfg.cfg.NumClasses - 1));
        regs.irq_done_en[ch] = $urandom_range(99) < cfg.irq_en_pct;
        regs.irq_err_en[ch]  = $urandom_range(99) < cfg.irq_en_pct;
      end
    end
    spm.ch_class  = regs.ch_class;
    spm.stall_ppm = cfg.spm_stall_ppm;
    src_part      = (cfg.spm_bytes / 2) / cfg.channels;
    // the scratchpad sources of channel ch lie in its part of the lower half
    for (int unsigned w = 0; w < cfg.spm_bytes / 8; w++) spm.owner[w] = int'((4 * w) / src_part);
    model = new(cfg.channels, cfg.spm_bytes, cfg.seed, cfg.beat_bytes, 32'(cfg.upper_bits));
    foreach (spm.mem[w]) model.spm_init(w, spm.mem[w]);
    spm_slot_bytes = (cfg.spm_bytes / 2) / ((cfg.spm_bytes >= 32768) ? 16 : 4);
    spm_slot_busy  = new[(cfg.spm_bytes / 2) / spm_slot_bytes];
    inflight       = new[cfg.channels];
    events         = new[cfg.channels];
    statuses_since_reset = new[cfg.channels];
    ctrl.upper_bits = cfg.upper_bits;
    ctrl.rst_n      = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Processes
  // ---------------------------------------------------------------------------------------------

  task start();
    foreach (mem[ch]) begin
      automatic int unsigned k = ch;
      fork
        mem[k].run();
        rules[k].run();
      join_none
    end
    fork
      spm.run();
      reg_drv.run();
      event_monitor();
      watchdog();
    join_none
  endtask

  task event_monitor();
    forever begin
      @(negedge ctrl.clk_i);
      if (ctrl.rst_n !== 1'b1) continue;
      for (int unsigned ch = 0; ch < cfg.channels; ch++) begin
        if (ctrl.event_pulse[ch]) events[ch]++;
      end
      if (!irq_enabled() && !irq_changing) begin
        rpt.check(ctrl.irq_host === 1'b0, "irq_host_o high with every interrupt enable off");
      end
      if (mem[0].vif.s_w_valid && mem[0].vif.s_w_ready) begin
        if (w_first < 0) w_first = ctrl.cycle;
        w_last = ctrl.cycle;
      end
    end
  endtask

  function bit irq_enabled();
    foreach (regs.irq_done_en[ch]) if (regs.irq_done_en[ch] || regs.irq_err_en[ch]) return 1'b1;
    return 1'b0;
  endfunction

  // At the end, with every entry taken: irq_host_o is the OR of IRQ_ERR_EN and ERROR (DMA
  // document, Host interrupt; IRQ_DONE_EN finds no entry waiting).
  task check_irq_end();
    bit want;
    want = 1'b0;
    for (int unsigned ch = 0; ch < cfg.channels; ch++) begin
      dma_regs::ch_status_t st;
      regs.status(setup_src(), ch, st);
      rpt.check(st.done_count == 0 && !st.active && st.queued == 0,
                $sformatf("channel %0d at the end: CH_STATUS %p", ch, st));
      want |= regs.irq_err_en[ch] && st.error;
    end
    wait_cycles(3);
    rpt.check(ctrl.irq_host === want, $sformatf("irq_host_o %b at the end, expected %b",
                                                ctrl.irq_host, want));
  endtask

  task watchdog();
    while (ctrl.cycle < longint'(cfg.watchdog)) @(posedge ctrl.clk_i);
    $display("watchdog: %0d pushed, %0d statuses, %0d pushes without credit, %0d resets", pushed,
             done, credit_waits, resets);
    foreach (inflight[ch]) begin
      $display("channel %0d: %0d descriptors without status", ch, inflight[ch].size());
      foreach (inflight[ch][i]) $display("  %s", inflight[ch][i].sprint());
    end
    dl_common_tb_pkg::dl_tb_report::timeout($sformatf("%0d cycles", cfg.watchdog));
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge ctrl.clk_i);
  endtask

  // Reset of the DMA (the agents and the port model follow rst_n): every descriptor without a
  // status is forgotten by the model (its destination bytes unknown), then the channels are set
  // up again.
  task reset_dut(int unsigned cycles);
    in_reset = 1'b1;
    epoch++;
    @(negedge ctrl.clk_i);
    ctrl.rst_n = 1'b0;
    model.reset();
    staged.delete();
    foreach (inflight[ch]) begin
      foreach (inflight[ch][i]) free_slot(inflight[ch][i]);
      inflight[ch].delete();
      events[ch]               = 0;
      statuses_since_reset[ch] = 0;
    end
    repeat (cycles) @(negedge ctrl.clk_i);
    ctrl.rst_n = 1'b1;
    repeat (4) @(negedge ctrl.clk_i);
    rpt.check(ctrl.irq_host === 1'b0, "irq_host_o not 0 after reset");
    // every channel at its reset state, whatever the reset cut (DMA document, Registers)
    for (int unsigned ch = 0; ch < cfg.channels; ch++) begin
      logic [31:0] v;
      regs.rd_ok(setup_src(), dma_regs::ch_reg(ch, dma_regs::ChStatus), v);
      rpt.check(v === 32'h0004_0000, $sformatf("channel %0d: CH_STATUS %h after reset", ch, v));
      regs.rd_ok(setup_src(), dma_regs::ch_reg(ch, dma_regs::ChDoneHead), v);
      rpt.check(v === 32'h0, $sformatf("channel %0d: CH_DONE_HEAD %h after reset", ch, v));
      regs.rd_ok(setup_src(), dma_regs::ch_reg(ch, dma_regs::ChCtrl), v);
      rpt.check(v === 32'h1, $sformatf("channel %0d: CH_CTRL %h after reset", ch, v));
    end
    regs.setup(setup_src());
    in_reset = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Descriptor generation
  // ---------------------------------------------------------------------------------------------

  function int alloc_fab_slot();
    int free[$];
    foreach (fab_slot_busy[i]) if (!fab_slot_busy[i]) free.push_back(i);
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size() - 1)];
  endfunction

  function int alloc_spm_slot();
    int free[$];
    foreach (spm_slot_busy[i]) if (!spm_slot_busy[i]) free.push_back(i);
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size() - 1)];
  endfunction

  // The channel whose descriptor owns the words of scratchpad destination slot i (-1: none).
  function void own_spm_slot(int unsigned i, int ch);
    int unsigned w0;
    w0 = (cfg.spm_bytes / 2 + i * spm_slot_bytes) / 4;
    for (int unsigned w = w0; w < w0 + spm_slot_bytes / 4; w++) spm.owner[w] = ch;
  endfunction

  function void free_slot(dma_desc d);
    if (d.slot >= 1000 && d.slot < 2000) own_spm_slot(d.slot - 1000, -1);
    if (d.slot2 >= 1000 && d.slot2 < 2000) own_spm_slot(d.slot2 - 1000, -1);
    if (d.slot < 0) return;
    if (d.slot == 2000) fab_top_busy = 1'b0;
    else if (d.slot >= 1000) spm_slot_busy[d.slot-1000] = 1'b0;
    else fab_slot_busy[d.slot] = 1'b0;
    if (d.slot2 == 2000) fab_top_busy = 1'b0;
    else if (d.slot2 >= 1000) spm_slot_busy[d.slot2-1000] = 1'b0;
    d.slot2 = -1;
    d.slot = -1;
  endfunction

  // Row length and rows for a side whose extent may not pass max_extent.
  function void pick_shape(dma_desc d, int unsigned max_extent, bit allow_2d);
    int unsigned max_len;
    max_len = (max_extent > 4096) ? 4096 : max_extent;
    if (allow_2d && ($urandom_range(99) < cfg.pct_2d) && ($urandom_range(9) == 0)) begin
      // many short rows: the row generator and the realigner's row FIFO at one row per beat
      d.len        = $urandom_range(12, 1);
      d.src_stride = d.len + $urandom_range(40);
      d.dst_stride = d.len + $urandom_range(40);
      d.rows       = $urandom_range(300, 20);
      while ((d.rows > 2) && (d.src_extent() > max_extent || d.dst_extent() > max_extent)) begin
        d.rows = d.rows / 2;
      end
      if (d.src_extent() > max_extent || d.dst_extent() > max_extent) begin
        d.rows       = 1;
        d.src_stride = 0;
        d.dst_stride = 0;
      end
    end else if (allow_2d && ($urandom_range(99) < cfg.pct_2d)) begin
      d.rows = $urandom_range(8, 2);
      if ($urandom_range(99) < cfg.pct_small) d.len = $urandom_range(16, 1);
      else d.len = $urandom_range(max_extent / (2 * d.rows), 1);
      d.src_stride = d.len + (($urandom_range(3) == 0) ? 0 : $urandom_range(96));
      d.dst_stride = d.len + (($urandom_range(3) == 0) ? 0 : $urandom_range(96));
      if (d.src_extent() > max_extent || d.dst_extent() > max_extent) begin
        d.src_stride = d.len;
        d.dst_stride = d.len;
      end
    end else begin
      d.rows       = 1;
      d.src_stride = 0;
      d.dst_stride = 0;
      if ($urandom_range(99) < cfg.pct_small) d.len = $urandom_range(16, 1);
      else if ($urandom_range(1) == 0) d.len = $urandom_range(256, 17);
      else if ($urandom_range(9) != 0) d.len = $urandom_range(max_len, 17);
      else d.len = $urandom_range(max_extent, 17);  // rows over several 4 KiB pages
      if (d.len > max_extent) d.len = max_extent;
    end
  endfunction

  // A start offset for extent bytes inside [0, area): any byte alignment; at pct_cross just
  // below a 4 KiB boundary of the area.
  function int unsigned pick_offset(int unsigned area, int unsigned extent);
    int unsigned off;
    off = $urandom_range(area - extent);
    if ((area > 4096) && (extent > 1) && ($urandom_range(99) < cfg.pct_cross)) begin
      int unsigned boundary;
      boundary = 4096 * $urandom_range((area - 1) / 4096, 1);
      off      = boundary - $urandom_range((extent > 64) ? 64 : extent - 1, 1);
      if (off + extent > area) off = area - extent;
    end
    return off;
  endfunction

  // A 1D descriptor of len bytes for a descriptor stream, or null when no destination slot is
  // free: dir 0 fabric to scratchpad, 1 scratchpad to fabric, 3 scratchpad to scratchpad.
  // Sources in the lower src_frac_pct percent of the source area (a test keeps the rest for
  // descriptors of its own); any byte alignment, or with aligned both ends on a boundary of
  // align bytes.
  function dma_desc gen_stream_desc(int unsigned ch, int unsigned dir, int unsigned len,
                                    bit aligned, int unsigned align = 256,
                                    int unsigned src_frac_pct = 100);
    dma_desc     d;
    int          slot;
    int unsigned src_area;
    int unsigned dst_area;
    int unsigned off;
    d    = new();
    d.ch = ch;
    slot = (dir == 1) ? alloc_fab_slot() : alloc_spm_slot();
    if (slot < 0) return null;
    d.len        = len;
    d.rows       = 1;
    d.src_stride = 0;
    d.dst_stride = 0;
    src_area     = ((dir == 0) ? FabSrcBytes : src_part) * src_frac_pct / 100;
    dst_area     = (dir == 1) ? FabSlotBytes : spm_slot_bytes;
    off          = aligned ? align * $urandom_range((src_area - len) / align) :
                             pick_offset(src_area, len);
    d.src        = ((dir == 0) ? FabSrc : dl_pkg::SpmBase + ch * src_part) + off;
    off          = aligned ? align * $urandom_range((dst_area - len) / align) :
                             pick_offset(dst_area, len);
    if (dir == 1) begin
      d.dst  = FabDst + slot * FabSlotBytes + off;
      d.slot = slot;
      fab_slot_busy[slot] = 1'b1;
    end else begin
      d.dst  = dl_pkg::SpmBase + cfg.spm_bytes / 2 + slot * spm_slot_bytes + off;
      d.slot = 1000 + slot;
      spm_slot_busy[slot] = 1'b1;
      own_spm_slot(slot, int'(ch));
    end
    return d;
  endfunction

  // A new descriptor for ch, or null when no destination slot is free.
  function dma_desc gen_desc(int unsigned ch);
    dma_desc     d;
    int unsigned dir;  // 0 fabric->spm, 1 spm->fabric, 2 fabric->fabric, 3 spm->spm
    int unsigned r;
    int          slot;
    int unsigned src_area;
    int unsigned dst_area;
    bit          illegal;
    bit          walk;
    d    = new();
    d.ch = ch;
    r    = $urandom_range(99);
    if (r < cfg.pct_f2s) dir = 0;
    else if (r < cfg.pct_f2s + cfg.pct_s2f) dir = 1;
    else if (r < cfg.pct_f2s + cfg.pct_s2f + cfg.pct_f2f) dir = 2;
    else dir = 3;
    slot = (dir == 0 || dir == 3) ? alloc_spm_slot() : alloc_fab_slot();
    if (slot < 0) return null;
    src_area = (dir == 0 || dir == 2) ? FabSrcBytes : src_part;
    dst_area = (dir == 0 || dir == 3) ? spm_slot_bytes : FabSlotBytes;
    illegal = (cfg.pct_region > 0) && ($urandom_range(99) < cfg.pct_region);
    walk    = illegal && ($urandom_range(2) != 0);
    if (walk) pick_walk_shape(d, (src_area < dst_area) ? src_area : dst_area);
    else pick_shape(d, (src_area < dst_area) ? src_area : dst_area, 1'b1);
    if (dir == 0 || dir == 2) d.src = FabSrc + pick_offset(src_area, d.src_extent());
    else d.src = dl_pkg::SpmBase + ch * src_part + pick_offset(src_area, d.src_extent());
    if (dir == 0 || dir == 3) begin
      d.dst  = dl_pkg::SpmBase + cfg.spm_bytes / 2 + slot * spm_slot_bytes
             + pick_offset(dst_area, d.dst_extent());
      d.slot = 1000 + slot;
      spm_slot_busy[slot] = 1'b1;
      own_spm_slot(slot, int'(ch));
    end else begin
      d.dst  = FabDst + slot * FabSlotBytes + pick_offset(dst_area, d.dst_extent());
      d.slot = slot;
      fab_slot_busy[slot] = 1'b1;
    end
    if (!walk && (d.rows > 1)) step_down(d);
    if (illegal) make_illegal(d, walk);
    return d;
  endfunction

  function string max_reads();
    string t;
    t = "";
    foreach (rules[ch]) begin
      t = {t, $sformatf("%0d (%0d beats) ", rules[ch].max_reads_open,
                        rules[ch].max_read_beats_open)};
    end
    return t;
  endfunction

  // Statistics of the descriptors pushed.
  function void count(dma_desc d);
    int unsigned dir;
    dir = is_fabric(d.src) ? (is_fabric(d.dst) ? 2 : 0) : (is_fabric(d.dst) ? 1 : 3);
    dirs[dir]++;
    if (d.rows > 1) descs_2d++;
    if (d.len <= 16) short_descs++;
    if (crosses_4k(d)) crossings++;
    if (d.rows > 1 && (d.src_stride[31] || d.dst_stride[31])) downs++;
    align_hit[d.src % cfg.beat_bytes][d.dst % cfg.beat_bytes] = 1'b1;
  endfunction

  // Source and destination offset pairs in a beat that some pushed descriptor had.
  function int unsigned align_pairs();
    int unsigned n;
    n = 0;
    for (int unsigned a = 0; a < cfg.beat_bytes; a++) begin
      for (int unsigned b = 0; b < cfg.beat_bytes; b++) n += align_hit[a][b];
    end
    return n;
  endfunction

  // A 2D side may run downward (DMA document, Descriptor: a stride of 2^32 - k steps down by
  // k): row 0 then starts at the top of the extent that was placed for it.
  function void step_down(dma_desc d);
    if ($urandom_range(99) < cfg.pct_down) begin
      d.src        = d.src + (d.rows - 1) * d.src_stride;
      d.src_stride = -d.src_stride;
    end
    if ($urandom_range(99) < cfg.pct_down) begin
      d.dst        = d.dst + (d.rows - 1) * d.dst_stride;
      d.dst_stride = -d.dst_stride;
    end
  endfunction

  // An illegal row (DMA document, Descriptor, "Regions and direction"): row 0 of one side in a
  // hole or the peripheral region, or a 2D side whose row k steps out of its region (the
  // scratchpad's end, the fabric's end at 2^32) with rows 0 .. k-1 legal. The stepping side
  // uses a region end the descriptor owns for its run (the scratchpad's top slot, the
  // fabric's last 64 KiB), so no other descriptor's bytes are read or written there.
  // The shape of a stepping descriptor: 2 .. 6 rows, strides of len + 16 .. len + 64, an
  // extent within cap (its other side's area and the stepping area).
  function void pick_walk_shape(dma_desc d, int unsigned cap);
    int unsigned len_max;
    if (cap > spm_slot_bytes) cap = spm_slot_bytes;
    d.rows  = $urandom_range(6, 2);
    len_max = (cap - (d.rows - 1) * 64) / d.rows;
    if (len_max > 200) len_max = 200;
    d.len        = $urandom_range(len_max, 1);
    d.src_stride = d.len + 16 + $urandom_range(48);
    d.dst_stride = d.len + 16 + $urandom_range(48);
  endfunction

  function void make_illegal(dma_desc d, bit walk);
    bit          on_src;
    logic [31:0] base;
    on_src = $urandom_range(1);
    if (!walk) begin
      case ($urandom_range(2))
        0: base = 32'h0000_1000 + $urandom_range(32'h00FF_0000);
        1: base = dl_pkg::PeriphBase + $urandom_range(32'h000F_F000);
        default: base = dl_pkg::SpmBase + cfg.spm_bytes + $urandom_range(4096);
      endcase
      if (on_src) d.src = base;
      else d.dst = base;
      d.fault = $sformatf("%s row 0 at %h outside a region", on_src ? "source" : "destination",
                          base);
    end else begin
      int unsigned k;
      int          off;
      int unsigned stride;
      logic [31:0] region_end;
      int unsigned room;
      bit          fabric;
      int          top;
      fabric = $urandom_range(1) || spm_slot_busy[spm_slot_busy.size()-1];
      if (fabric && fab_top_busy) return;
      stride = on_src ? d.src_stride : d.dst_stride;
      if (fabric) begin
        region_end   = 32'h0;  // 2^32
        room         = 32'h1_0000;
        fab_top_busy = 1'b1;
        top          = 2000;
      end else begin
        region_end = dl_pkg::SpmBase + cfg.spm_bytes;
        room       = spm_slot_bytes;
        spm_slot_busy[spm_slot_busy.size()-1] = 1'b1;
        own_spm_slot(spm_slot_busy.size() - 1, int'(d.ch));
        top        = 1000 + spm_slot_busy.size() - 1;
      end
      d.slot2 = top;
      k       = $urandom_range(d.rows - 1, 1);
      off     = int'($urandom_range(d.len + 15)) - 16;  // row k's first byte at end - off
      if (int'(k * stride) + off > int'(room)) off = int'(room) - int'(k * stride);
      base = region_end - 32'(k * stride) - 32'(off);
      if (on_src) d.src = base;
      else d.dst = base;
      d.fault = $sformatf("%s row %0d of %0d steps out of its region at %h", on_src ? "source" :
                          "destination", k, d.rows, region_end);
    end
  endfunction

  function bit crosses_4k(dma_desc d);
    for (int unsigned r = 0; r < d.rows; r++) begin
      logic [31:0] s;
      logic [31:0] t;
      s = d.src + r * d.src_stride;
      t = d.dst + r * d.dst_stride;
      if ((s[31:12] != (s + d.len - 1) >> 12) || (t[31:12] != (t + d.len - 1) >> 12)) return 1;
    end
    return 0;
  endfunction

  function bit is_fabric(logic [31:0] addr);
    return addr >= dl_pkg::FabricBase;
  endfunction

  function logic [63:0] axi_addr(logic [31:0] addr);
    return {cfg.upper_bits, addr[30:0]};
  endfunction

  // A random byte of one row of a side.
  function logic [31:0] pick_byte(logic [31:0] base, int unsigned stride, dma_desc d);
    return base + $urandom_range(d.rows - 1) * stride + $urandom_range(d.len - 1);
  endfunction

  // Error injection: a read error somewhere in the source or a write error in the destination,
  // as SLVERR or DECERR on the fabric (the beat holding the byte) or err on the scratchpad
  // word. The region stays for the rest of the test (other descriptors that touch it get the
  // error too, and the model knows).
  function void inject(dma_desc d);
    bit          rd;
    logic [31:0] a;
    rd = 1'b0;
    if ($urandom_range(99) < cfg.pct_rd_err) rd = 1'b1;
    else if (!($urandom_range(99) < cfg.pct_wr_err)) return;
    a = rd ? pick_byte(d.src, d.src_stride, d) : pick_byte(d.dst, d.dst_stride, d);
    if (is_fabric(a)) begin
      logic [63:0] lo;
      logic [1:0]  resp;
      lo   = axi_addr(a) & ~64'(cfg.beat_bytes - 1);
      resp = $urandom_range(1) ? 2'b10 : 2'b11;
      foreach (mem[ch]) void'(mem[ch].add_error(lo, lo + 64'(cfg.beat_bytes), resp, -1, rd, !rd));
      model.add_error(2, longint'(lo), longint'(lo) + 1, rd, !rd);
      d.fault = $sformatf("%s %s at %h", rd ? "read" : "write", (resp == 2'b10) ? "SLVERR" :
                          "DECERR", lo);
    end else begin
      int unsigned w;
      w = (a - dl_pkg::SpmBase) >> 2;
      spm.add_error(w, w + 1, rd, !rd);
      model.add_error(1, longint'(4 * w), longint'(4 * w + 4), rd, !rd);
      d.fault = $sformatf("%s scratchpad err at word %0d", rd ? "read" : "write", w);
    end
    errs_injected++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Push and completion
  // ---------------------------------------------------------------------------------------------

  // The register-bus requester of channel ch's thread (core slots, the slave-port path and
  // the debug module have staging registers; the reserved index NumCores + 1 is left out), and
  // of the setup and control accesses.
  function logic [3:0] chan_src(int unsigned ch);
    int unsigned n;
    n = cfg.cfg.NumCores + 2;
    return (ch % n == cfg.cfg.NumCores + 1) ? 4'(cfg.cfg.NumCores + 2) : 4'(ch % n);
  endfunction

  function logic [3:0] setup_src();
    return 4'(cfg.cfg.NumCores);
  endfunction

  // Stages d in its thread's requester and pushes it when CH_STATUS gives a credit and the
  // channel is not aborting; the model learns it in the same step as the register push.
  // pushed_ok: 0 when there was no credit (try again later).
  task push(dma_desc d, output bit pushed_ok);
    bit                     err;
    dma_regs::ch_status_t   st;
    logic [3:0]             src;
    int                     my_epoch;
    pushed_ok = 1'b0;
    if (in_reset) return;
    my_epoch = epoch;
    src      = chan_src(d.ch);
    d.tag    = next_tag++;
    regs.stage(src, d);
    staged[src] = d;
    push_lock.get();
    regs.status(src, d.ch, st);
    if (!in_reset && (epoch == my_epoch)) check_status(d.ch, st);
    if (in_reset || (epoch != my_epoch) || (st.credits == 0) || st.aborting) begin
      if (!in_reset && (epoch == my_epoch)) credit_waits++;
      push_lock.put();
      return;
    end
    d.number     = model.push(d.ch, d);
    d.push_cycle = ctrl.cycle;
    inflight[d.ch].push_back(d);
    regs.push(src, d, err);
    if (in_reset || (epoch != my_epoch)) begin
      // the reset forgot it with everything else
    end else if (err) begin
      rpt.error($sformatf("push refused with %0d credits: %s", st.credits, d.sprint()));
      model.drop_last(d.ch);
      void'(inflight[d.ch].pop_back());
    end else begin
      pushed_ok = 1'b1;
      pushed++;
      count(d);
    end
    push_lock.put();
  endtask

  // Push without reading CH_STATUS, for descriptor streams: the caller holds fewer than
  // DescDepth descriptors of the channel (pushed, entry not yet taken), so the channel has a
  // credit unless it is ABORTING (DMA document, Registers: CREDITS). Only the staging
  // registers whose value differs from the requester's last staged one are written (the
  // staging registers keep their values across a push). pushed_ok: 0 when the push was
  // refused (the model forgets it, fast_refused counts it).
  task push_fast(dma_desc d, output bit pushed_ok);
    bit          err;
    logic [3:0]  src;
    int          my_epoch;
    pushed_ok = 1'b0;
    if (in_reset) return;
    my_epoch = epoch;
    src      = chan_src(d.ch);
    d.tag    = next_tag++;
    stage_diff(src, d);
    push_lock.get();
    if (in_reset || (epoch != my_epoch)) begin
      push_lock.put();
      return;
    end
    d.number     = model.push(d.ch, d);
    d.push_cycle = ctrl.cycle;
    inflight[d.ch].push_back(d);
    regs.push(src, d, err);
    if (in_reset || (epoch != my_epoch)) begin
      // the reset forgot it with everything else
    end else if (err) begin
      model.drop_last(d.ch);
      void'(inflight[d.ch].pop_back());
      fast_refused++;
    end else begin
      pushed_ok = 1'b1;
      pushed++;
      count(d);
    end
    push_lock.put();
  endtask

  // The staging registers of src that differ from what src staged last.
  task stage_diff(logic [3:0] src, dma_desc d);
    bit all;
    all = !staged.exists(src) || regs.last_aborted;
    if (all || (staged[src].src != d.src)) regs.wr_ok(src, dma_regs::RegSrc, d.src);
    if (all || (staged[src].dst != d.dst)) regs.wr_ok(src, dma_regs::RegDst, d.dst);
    if (all || (staged[src].len != d.len)) regs.wr_ok(src, dma_regs::RegRowBytes, 32'(d.len));
    if (all || (staged[src].rows != d.rows)) regs.wr_ok(src, dma_regs::RegRows, 32'(d.rows));
    if (all || (staged[src].src_stride != d.src_stride)) begin
      regs.wr_ok(src, dma_regs::RegSrcStride, 32'(d.src_stride));
    end
    if (all || (staged[src].dst_stride != d.dst_stride)) begin
      regs.wr_ok(src, dma_regs::RegDstStride, 32'(d.dst_stride));
    end
    staged[src] = d;
  endtask

  // The model learns the abort before the write is sent, so that an ABORTED entry taken by the
  // channel's thread right after the write is already allowed (an abort that a reset cuts is
  // forgotten with everything else).
  // CH_STATUS against what the channel's thread knows (DMA document, Registers): every
  // descriptor pushed and not yet popped holds a credit, CREDITS = min(credits, free FIFO
  // entries), and the queued and waiting descriptors are among the held ones.
  function void check_status(int unsigned ch, dma_regs::ch_status_t st);
    int unsigned held;
    int unsigned want;
    held = inflight[ch].size();
    want = dma_regs::DoneDepth - held;
    if (dma_regs::DescDepth - st.queued < want) want = dma_regs::DescDepth - st.queued;
    status_checks++;
    model_rpt.check((st.queued <= dma_regs::DescDepth) && (st.credits == want) &&
                    (st.done_count <= held) && (st.queued + st.done_count <= held),
                    $sformatf("channel %0d: CH_STATUS %p with %0d descriptors held", ch, st,
                              held));
  endfunction

  task abort(int unsigned ch);
    push_lock.get();
    model.abort(ch);
    aborts++;
    regs.cmd(setup_src(), ch, dma_regs::CmdAbort);
    push_lock.put();
  endtask

  // Takes the oldest completion entry of ch, if there is one; returns whether it took one.
  // After READ_ERROR or WRITE_ERROR the channel is stopped: the thread restarts it.
  task poll(int unsigned ch, output bit took);
    int          status;
    bit          region;
    logic [15:0] tag;
    int          my_epoch;
    my_epoch = epoch;
    took     = 1'b0;
    regs.take(chan_src(ch), ch, status, region, tag);
    if ((status == dma_regs::StatusNone) || in_reset || (epoch != my_epoch)) return;
    took = 1'b1;
    if (inflight[ch].size() == 0) begin
      model_rpt.error($sformatf({"channel %0d: completion entry (status %0d tag %h) with no ",
                                 "descriptor in flight"}, ch, status, tag));
      return;
    end
    begin
      dma_desc d;
      string   msg;
      d            = inflight[ch].pop_front();
      d.status     = status;
      d.region     = region;
      d.done_cycle = ctrl.cycle;
      msg          = model.complete(ch, status, region);
      model_rpt.check(msg == "", {msg, " [", d.sprint(), "]"});
      model_rpt.check(tag == d.tag, $sformatf("channel %0d: completion tag %h, oldest pushed %s",
                                              ch, tag, d.sprint()));
      free_slot(d);
      done++;
      statuses_since_reset[ch]++;
      if (status < 5) status_count[status]++;
      if (region) regions++;
    end
    if (auto_restart &&
        ((status == dma_regs::StatusReadError) || (status == dma_regs::StatusWriteError))) begin
      regs.cmd(chan_src(ch), ch, ($urandom_range(1) == 0) ? dma_regs::CmdRestart :
               (dma_regs::CmdRestart | dma_regs::CmdClearFlags));
      restarts++;
    end
  endtask

  // One channel's stream: up to max_pending descriptors in flight, quota in all.
  task channel_stream(int unsigned ch, int unsigned quota);
    int unsigned issued;
    int unsigned idle_polls;
    issued     = 0;
    idle_polls = 0;
    while ((issued < quota) || (inflight[ch].size() > 0)) begin
      bit took;
      while (in_reset) wait_cycles(1);
      if ((issued < quota) && (inflight[ch].size() < cfg.max_pending) &&
          ($urandom_range(3) != 0)) begin
        dma_desc d;
        bit      ok;
        d = gen_desc(ch);
        if (d != null) begin
          inject(d);
          push(d, ok);
          if (ok) begin
            issued++;
            continue;
          end
          free_slot(d);
        end
      end
      if (in_reset) continue;
      poll(ch, took);
      if (!took) wait_cycles($urandom_range(20, 1));
    end
  endtask

  // Random aborts and resets while the streams run.
  task disturb(ref bit stop);
    while (!stop) begin
      wait_cycles(1);
      if ((cfg.reset_ppm > 0) && ($urandom_range(999_999) < cfg.reset_ppm)) begin
        resets++;
        reset_dut($urandom_range(12, 1));
      end
      if ((cfg.abort_ppm > 0) && ($urandom_range(999_999) < cfg.abort_ppm)) begin
        int unsigned ch;
        ch = $urandom_range(cfg.active_channels - 1);
        if (inflight[ch].size() > 0) abort(ch);
      end
    end
  endtask

  // Every channel at once, descs descriptors in all, with the disturbances of the knobs.
  task run_streams();
    bit stop;
    stop = 1'b0;
    fork
      disturb(stop);
    join_none
    // wait fork inside a process of its own waits for the streams only, not for the agents and
    // the disturbance forked by this process's parents
    fork
      begin
        int unsigned quota;
        quota = (cfg.descs + cfg.active_channels - 1) / cfg.active_channels;
        for (int unsigned ch = 0; ch < cfg.active_channels; ch++) begin
          automatic int unsigned k = ch;
          fork
            channel_stream(k, quota);
          join_none
        end
        wait fork;
      end
    join
    stop = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------

  // Both memories against the model: every fabric byte the model or the design wrote, every
  // scratchpad byte. Bytes the model does not know (a descriptor that ended with an error or
  // aborted, a reset) are not compared.
  function void check_images();
    int unsigned n;
    int unsigned fab_checked;
    int unsigned fab_unknown;
    int unsigned spm_checked;
    bit          seen[logic [63:0]];
    fab_checked = 0;
    fab_unknown = 0;
    n = model.fabric_snapshot();
    for (int i = 0; i < int'(n); i++) seen[64'(model.fabric_snapshot_addr(i))] = 1'b1;
    foreach (image.mem[a]) seen[a] = 1'b1;
    foreach (seen[a]) begin
      byte unsigned want;
      byte unsigned got;
      if (!model.fabric_byte(longint'(a), want)) begin
        fab_unknown++;
        continue;
      end
      got = image.read_byte(a);
      fab_checked++;
      model_rpt.check(got == want, $sformatf("fabric byte %h: %h, the model holds %h", a, got,
                                             want));
    end
    spm_checked = 0;
    for (int unsigned b = 0; b < cfg.spm_bytes; b++) begin
      byte unsigned want;
      byte unsigned got;
      if (!model.spm_byte(b, want)) continue;
      got = spm.mem[b/4][8*(b%4)+:8];
      spm_checked++;
      model_rpt.check(got == want, $sformatf("scratchpad byte %h: %h, the model holds %h", b, got,
                                             want));
    end
    $display("images: %0d fabric bytes compared (%0d unknown), %0d scratchpad bytes compared",
             fab_checked, fab_unknown, spm_checked);
  endfunction

  // Completion events since the last reset: one per status read.
  function void check_events();
    for (int unsigned ch = 0; ch < cfg.channels; ch++) begin
      model_rpt.check(events[ch] == statuses_since_reset[ch],
                      $sformatf("channel %0d: %0d completion events, %0d statuses", ch,
                                events[ch], statuses_since_reset[ch]));
    end
  endfunction

  task finish();
    int unsigned waited;
    // let the last writes land and the ports drain
    waited = 0;
    while (waited < 2000) begin
      bit busy;
      busy = 1'b0;
      foreach (mem[ch]) busy |= (mem[ch].drv.outstanding() != 0);
      if (!busy) break;
      wait_cycles(1);
      waited++;
    end
    wait_cycles(20);
    foreach (mem[ch]) begin
      rpt.check(mem[ch].drv.outstanding() == 0,
                $sformatf("channel %0d: %0d AXI bursts still open", ch, mem[ch].drv.outstanding()));
    end
    foreach (inflight[ch]) begin
      rpt.check(inflight[ch].size() == 0, $sformatf("channel %0d: %0d descriptors without status",
                                                    ch, inflight[ch].size()));
    end
    check_irq_end();
    check_images();
    check_events();
    $display("%s", $sformatf({"descriptors: %0d pushed, %0d statuses (OK %0d, read error %0d, ",
                              "write error %0d, ",
              "aborted %0d); %0d 2D, %0d of at most 16 bytes, %0d crossing 4 KiB; directions ",
              "f2s %0d s2f %0d f2f %0d s2s %0d; %0d errors injected, %0d aborts, %0d resets"},
             pushed, done, status_count[1], status_count[2], status_count[3], status_count[4],
             descs_2d, short_descs, crossings, dirs[0], dirs[1], dirs[2], dirs[3], errs_injected,
             aborts, resets));
    $display("2D descriptors stepping down: %0d; REGION entries: %0d; restarts: %0d", downs,
             regions, restarts);
    $display("source/destination offset pairs in a beat: %0d of %0d", align_pairs(),
             cfg.beat_bytes * cfg.beat_bytes);
    foreach (mem[ch]) $display("%s", mem[ch].stats());
    $display("scratchpad ports: %0d reads, %0d writes, %0d err responses, %0d classes checked",
             spm.reads, spm.writes, spm.err_rsps, spm.class_checks);
    $display("CH_STATUS checks: %0d; most read bursts outstanding per channel: %s", status_checks,
             max_reads());
  endtask
endclass
