// slv_cfg: knobs of a slave-port test, from plusargs: bursts, direction mix, the AXI agent's
// gaps and ready rates, the lane model's grant rate and stalls, the register model's ready rate
// and latency, the scratchpad address range the random bursts use, and the share of bursts drawn
// at a 4 KiB boundary.
class slv_cfg;
  dl_pkg::dl_cfg_t cfg;
  string       test       = "random";
  int unsigned seed       = 1;
  int unsigned bursts     = 2000;
  int unsigned max_len    = 255;     // longest scratchpad burst, AxLEN
  int unsigned long_pct   = 10;      // bursts drawn from the long range (16 .. max_len beats)
  int unsigned write_pct  = 50;
  int unsigned reg_pct    = 12;      // register bursts
  int unsigned hole_pct   = 6;       // DECERR bursts
  int unsigned type_pct   = 5;       // SLVERR bursts (FIXED, WRAP, reserved, AxSIZE > 3)
  int unsigned cross_pct  = 0;       // bursts at a 4 KiB boundary, most of them crossing it
  int unsigned push_pct   = 0;       // bursts to the work-queue push page (when present)
  int unsigned push_ready_pct = 70;  // push port ready per cycle
  int unsigned push_err_pct = 10;    // pushes the push model answers with err (dropped)
  int unsigned gap_pct    = 20;      // AW/W/AR idle cycles
  int unsigned ready_pct  = 70;      // B and R ready
  int unsigned gnt_pct    = 70;      // lane grant per cycle
  int unsigned stall_pct  = 3;       // chance per cycle of a lane stall of 1 .. stall_max cycles
  int unsigned stall_max  = 12;
  int unsigned reg_ready_pct = 60;
  int unsigned reg_busy_ready_pct = 0; // register ready while a response is outstanding
  int unsigned reg_lat_max = 6;
  int unsigned resets     = 0;       // resets under traffic
  bit          use_spm    = 1'b0;    // the lanes go to dl_spm
  bit          w_before_aw = 1'b1;
  int unsigned spm_base   = 0;       // byte range of scratchpad bursts
  int unsigned spm_span   = 0;       // 0: the whole scratchpad
  int unsigned max_out    = 8;       // bursts outstanding per direction
  int unsigned core_ps    = 2500;    // clk_core period (400 MHz)
  int unsigned fab_ps     = 2000;    // clk_fabric period (500 MHz)
  longint      watchdog_ns = 2000000;

  function new(dl_pkg::dl_cfg_t cfg);
    this.cfg = cfg;
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("bursts=%d", bursts));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("long_pct=%d", long_pct));
    void'($value$plusargs("write_pct=%d", write_pct));
    void'($value$plusargs("reg_pct=%d", reg_pct));
    void'($value$plusargs("hole_pct=%d", hole_pct));
    void'($value$plusargs("type_pct=%d", type_pct));
    void'($value$plusargs("cross_pct=%d", cross_pct));
    void'($value$plusargs("push_pct=%d", push_pct));
    void'($value$plusargs("push_ready_pct=%d", push_ready_pct));
    void'($value$plusargs("push_err_pct=%d", push_err_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("gnt_pct=%d", gnt_pct));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("reg_ready_pct=%d", reg_ready_pct));
    void'($value$plusargs("reg_busy_ready_pct=%d", reg_busy_ready_pct));
    void'($value$plusargs("reg_lat_max=%d", reg_lat_max));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("use_spm=%d", use_spm));
    void'($value$plusargs("w_before_aw=%d", w_before_aw));
    void'($value$plusargs("spm_base=%d", spm_base));
    void'($value$plusargs("spm_span=%d", spm_span));
    void'($value$plusargs("max_out=%d", max_out));
    void'($value$plusargs("core_ps=%d", core_ps));
    void'($value$plusargs("fab_ps=%d", fab_ps));
    void'($value$plusargs("watchdog_ns=%d", watchdog_ns));
    if ((spm_span == 0) || (spm_base + spm_span > dl_pkg::dl_spm_bytes(cfg))) begin
      spm_base = 0;
      spm_span = dl_pkg::dl_spm_bytes(cfg);
    end
  endfunction
endclass
