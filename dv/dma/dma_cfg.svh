// dma_cfg: the knobs of one DMA unit test, from the configuration and from plusargs. Rates are
// in percent per descriptor unless named otherwise.
class dma_cfg;
  // configuration of the design
  dl_pkg::dl_cfg_t cfg;
  int unsigned preset;
  int unsigned channels;
  int unsigned bursts;
  int unsigned word_ports;
  int unsigned beat_bytes;
  int unsigned spm_bytes;
  // test
  string       test = "random";
  int unsigned seed = 1;
  int unsigned descs = 200;           // descriptors over all channels
  int unsigned active_channels = 0;   // 0: every channel
  int unsigned max_pending = 6;       // descriptors in flight per channel
  int unsigned watchdog = 3000000;    // cycles
  // descriptor mix
  int unsigned pct_2d = 35;
  int unsigned pct_small = 30;        // lengths 1..16
  int unsigned pct_cross = 25;        // start just below a 4 KiB boundary
  int unsigned pct_down = 20;         // per 2D side: negative stride (rows step down)
  int unsigned pct_f2s = 40;          // fabric to scratchpad; the rest split below
  int unsigned pct_s2f = 35;          // scratchpad to fabric
  int unsigned pct_f2f = 15;          // fabric to fabric; the rest scratchpad to scratchpad
  // faults and events
  int unsigned pct_rd_err = 0;        // per descriptor: a read error inside its source
  int unsigned pct_wr_err = 0;        // per descriptor: a write error inside its destination
  int unsigned pct_region = 0;        // per descriptor: an illegal row
  bit          same_class = 1'b0;     // one CH_CTRL.CLASS for every channel (else random each)
  int unsigned irq_en_pct = 0;        // per channel: IRQ_DONE_EN, IRQ_ERR_EN set at setup
  int unsigned spm_stall_ppm = 0;     // per cycle and word port: a long grant stall
  int unsigned abort_ppm = 0;         // per cycle: abort a random busy channel
  int unsigned reset_ppm = 0;         // per cycle: reset under traffic
  // AXI memory and scratchpad ports
  int unsigned ready_pct = 80;
  int unsigned gap_pct = 10;
  int unsigned lat_min = 1;
  int unsigned lat_max = 40;
  bit          reorder = 1'b1;
  int unsigned interleave_pct = 30;
  int unsigned spm_gnt_pct = 70;
  int unsigned reg_rsp_ready_pct = 70;
  logic [8:0]  upper_bits;

  function new(dl_pkg::dl_cfg_t cfg, int unsigned preset);
    this.cfg   = cfg;
    this.preset = preset;
    channels   = cfg.DmaChannels;
    bursts     = cfg.DmaBursts;
    word_ports = cfg.DmaWordPorts;
    beat_bytes = cfg.MstDataBits / 8;
    spm_bytes  = dl_pkg::dl_spm_bytes(cfg);
  endfunction

  function void read_test();
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
  endfunction

  // The plusargs override the test's defaults.
  function void read_knobs();
    void'($value$plusargs("descs=%d", descs));
    void'($value$plusargs("channels=%d", active_channels));
    void'($value$plusargs("max_pending=%d", max_pending));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("pct_2d=%d", pct_2d));
    void'($value$plusargs("pct_small=%d", pct_small));
    void'($value$plusargs("pct_cross=%d", pct_cross));
    void'($value$plusargs("pct_down=%d", pct_down));
    void'($value$plusargs("pct_f2s=%d", pct_f2s));
    void'($value$plusargs("pct_s2f=%d", pct_s2f));
    void'($value$plusargs("pct_f2f=%d", pct_f2f));
    void'($value$plusargs("pct_rd_err=%d", pct_rd_err));
    void'($value$plusargs("pct_wr_err=%d", pct_wr_err));
    void'($value$plusargs("pct_region=%d", pct_region));
    void'($value$plusargs("abort_ppm=%d", abort_ppm));
    void'($value$plusargs("reset_ppm=%d", reset_ppm));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("reorder=%d", reorder));
    void'($value$plusargs("interleave_pct=%d", interleave_pct));
    void'($value$plusargs("spm_gnt_pct=%d", spm_gnt_pct));
    void'($value$plusargs("spm_stall_ppm=%d", spm_stall_ppm));
    void'($value$plusargs("irq_en_pct=%d", irq_en_pct));
    void'($value$plusargs("reg_rsp_ready_pct=%d", reg_rsp_ready_pct));
    if ((active_channels == 0) || (active_channels > channels)) active_channels = channels;
  endfunction

  function string sprint();
    return $sformatf({"test %s seed %0d preset %0d: %0d descriptors on %0d channels, 2D %0d%%, ",
                      "errors rd/wr %0d/%0d%%, abort %0d ppm, reset %0d ppm, AXI ready %0d%% ",
                      "gap %0d%% latency %0d..%0d reorder %0d, scratchpad grant %0d%%"},
                     test, seed, preset, descs, active_channels, pct_2d, pct_rd_err, pct_wr_err,
                     abort_ppm, reset_ppm, ready_pct, gap_pct, lat_min, lat_max, reorder,
                     spm_gnt_pct);
  endfunction
endclass
