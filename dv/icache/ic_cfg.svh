// ic_cfg: the knobs of one instruction-cache test, from the configuration and from plusargs.
// Rates are per cycle in parts per million (ppm) or percent (pct).
class ic_cfg;
  // configuration of the design
  int unsigned num_cores;
  int unsigned line_beats;
  int unsigned beat_bytes;
  int unsigned mshrs;
  int unsigned l0_bytes;
  int unsigned l1_bytes;
  int unsigned preset;
  // test
  string       test = "random";
  int unsigned seed = 1;
  int unsigned cycles = 20000;
  int unsigned watchdog = 3000;        // cycles a fetch may wait for its answer
  // cycles from a refill's last R beat to its MSHR's first cycle free (the reference model's
  // allocation order; instruction-cache document, Ordering and bandwidth)
  int unsigned mshr_free_cycles = 3;
  // code layout: every slot fetches from [code_base, code_base + code_bytes)
  logic [31:0] code_base = 32'h8000_0000;
  int unsigned code_bytes = 32768;
  int unsigned hot_lines = 8;          // redirect targets that repeat (loops)
  int unsigned hot_pct = 70;           // redirects to a hot target
  // fetch stream per slot
  int unsigned valid_pct = 80;
  int unsigned kill_ppm = 20000;
  int unsigned jump_ppm = 20000;       // predicted-taken redirects without kill
  int unsigned active_slots = 0;       // 0: every slot
  // invalidates and memory changes
  int unsigned flush_ppm = 300;        // fence.i of a random slot
  int unsigned inval_ppm = 200;        // cluster invalidate
  int unsigned change_ppm = 2000;      // a line of the image changes, then an invalidate
  int unsigned change_inval_max = 40;  // cycles from the change to its invalidate
  // errors
  int unsigned perm_err_lines = 2;     // lines with an always-failing beat
  int unsigned shot_err_ppm = 300;     // a one-time error on a random line
  // reset under traffic
  int unsigned reset_ppm = 150;
  // AXI memory
  int unsigned ready_pct = 70;
  int unsigned gap_pct = 20;
  int unsigned lat_min = 1;
  int unsigned lat_max = 30;
  bit          reorder = 1'b1;
  int unsigned interleave_pct = 30;
  logic [8:0]  upper_bits;

  function new(int unsigned num_cores, int unsigned line_beats, int unsigned beat_bytes,
               int unsigned mshrs, int unsigned l0_bytes, int unsigned l1_bytes,
               int unsigned preset);
    this.num_cores  = num_cores;
    this.line_beats = line_beats;
    this.beat_bytes = beat_bytes;
    this.mshrs      = mshrs;
    this.l0_bytes   = l0_bytes;
    this.l1_bytes   = l1_bytes;
    this.preset     = preset;
    code_bytes      = l1_bytes;
  endfunction

  // Reads the plusargs; +test and +seed first, the others override the test's defaults.
  function void read_test();
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
  endfunction

  function void read_knobs();
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("code_bytes=%d", code_bytes));
    void'($value$plusargs("valid_pct=%d", valid_pct));
    void'($value$plusargs("kill_ppm=%d", kill_ppm));
    void'($value$plusargs("jump_ppm=%d", jump_ppm));
    void'($value$plusargs("flush_ppm=%d", flush_ppm));
    void'($value$plusargs("inval_ppm=%d", inval_ppm));
    void'($value$plusargs("change_ppm=%d", change_ppm));
    void'($value$plusargs("perm_err_lines=%d", perm_err_lines));
    void'($value$plusargs("shot_err_ppm=%d", shot_err_ppm));
    void'($value$plusargs("reset_ppm=%d", reset_ppm));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("interleave_pct=%d", interleave_pct));
    void'($value$plusargs("active_slots=%d", active_slots));
    void'($value$plusargs("mshr_free_cycles=%d", mshr_free_cycles));
  endfunction

  function bit slot_active(int unsigned s);
    return (active_slots == 0) || (s < active_slots);
  endfunction

  function string sprint();
    return $sformatf({{"%s preset %0d seed %0d: %0d cycles, %0d slots, code %0d bytes, valid ",
                       "%0d%%, "},
                      "kill %0d ppm, flush %0d ppm, inval %0d ppm, change %0d ppm, reset %0d ppm"},
                     test, preset, seed, cycles, num_cores, code_bytes, valid_pct, kill_ppm,
                     flush_ppm, inval_ppm, change_ppm, reset_ppm);
  endfunction
endclass
