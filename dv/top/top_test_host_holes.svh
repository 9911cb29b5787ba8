// top_test_host_holes: FIXED and WRAP host bursts into the holes of the slave window, while the
// cores run top_prog.S. Fabric slave port document, Burst decode: an offset outside the
// scratchpad and the peripheral range, a page number of 16 or more (other than the work-queue
// push page), a page without a target and the per-core alias page are holes, answered DECERR;
// holes take precedence over burst-type errors, and a FIXED or WRAP burst elsewhere is answered
// SLVERR with no access. Each burst kind (FIXED and WRAP, read and write, 32- and 64-bit beats,
// one to sixteen beats) goes to each hole and, for SLVERR, to the host's scratchpad region and to
// cluster control's page; a write burst's B and every read beat are checked against the
// document here and against the cluster model by the scoreboard (as every host burst is). The
// scratchpad words under the SLVERR write bursts are written with INCR bursts first and read
// back after: unchanged.
class top_test_host_holes extends top_test_base;
  typedef struct {
    string       name;
    logic [63:0] addr;
    logic [1:0]  resp;
  } target_t;

  target_t targets[$];
  int unsigned bursts;

  function new(top_cfg cfg);
    super.new(cfg);
    bursts = 0;
    add("past the scratchpad", 64'(cfg.spm_bytes) + 64'h200, 2'b11);
    add("past the peripheral range", 64'h30_0000, 2'b11);
    add("last words of the window", 64'hff_ff80, 2'b11);
    add("page 0x11", 64'(dl_pkg::SlvPeriphOffset) + 64'h1_1000, 2'b11);
    add("page 0x80", 64'(dl_pkg::SlvPeriphOffset) + 64'h8_0040, 2'b11);
    add("page 0x0a (no target)", 64'(dl_pkg::SlvPeriphOffset) + 64'h0_a000, 2'b11);
    add("alias page", cfg.slv_reg(dl_pkg::PageCoreAlias, 12'h400), 2'b11);
    add("host scratchpad region", cfg.slv_spm(cfg.spm_host() + 32'h80), 2'b10);
    add("cluster control page", cfg.slv_reg(dl_pkg::PageClusterCtrl, 12'h000), 2'b10);
  endfunction

  function void add(string name, logic [63:0] addr, logic [1:0] resp);
    target_t t;
    t.name = name;
    t.addr = addr;
    t.resp = resp;
    targets.push_back(t);
  endfunction

  // The address of beat i of a FIXED or WRAP burst (AXI: a WRAP burst wraps at its total size).
  static function logic [63:0] beat_addr(logic [63:0] addr, logic [1:0] burst, int unsigned size,
                                         int unsigned len, int unsigned i);
    logic [63:0] bytes;
    logic [63:0] base;
    if (burst == 2'b00) return addr;
    bytes = 64'(len + 1) << size;
    base  = addr & ~(bytes - 1);
    return base + (((addr - base) + (64'(i) << size)) & (bytes - 1));
  endfunction

  // The byte lanes of a beat of 2**size bytes at addr on the 64-bit bus.
  static function logic [7:0] lanes(logic [63:0] addr, int unsigned size);
    if (size == 3) return 8'hff;
    return addr[2] ? 8'hf0 : 8'h0f;
  endfunction

  // One burst of each kind to target t: burst type (FIXED 0, WRAP 2), read and write.
  task bursts_to(target_t t, logic [1:0] burst, int unsigned size, int unsigned len);
    logic [63:0] data[$];
    logic [7:0]  strb[$];
    logic [63:0] rdata[$];
    logic [1:0]  rresp[$];
    logic [1:0]  resp;
    bit          aborted;
    string       what;
    what = $sformatf("%s %s size %0d len %0d to %s (%h)", burst == 2'b00 ? "FIXED" : "WRAP",
                     "write", size, len, t.name, t.addr);
    for (int unsigned i = 0; i <= len; i++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(lanes(beat_addr(t.addr, burst, size, len, i), size));
    end
    env.host.write_burst(t.addr, size, len, data, strb, resp, aborted, burst);
    env.rpt.check(!aborted, {what, ": aborted"});
    env.expect_resp(what, resp, t.resp);
    what = $sformatf("%s read size %0d len %0d to %s (%h)", burst == 2'b00 ? "FIXED" : "WRAP",
                     size, len, t.name, t.addr);
    env.host.read_burst(t.addr, size, len, rdata, rresp, aborted, burst);
    env.rpt.check(!aborted, {what, ": aborted"});
    env.rpt.check(rresp.size() == len + 1, $sformatf("%s: %0d beats", what, rresp.size()));
    foreach (rresp[i]) env.expect_resp($sformatf("%s beat %0d", what, i), rresp[i], t.resp);
    bursts += 2;
  endtask

  // The host region's words under the SLVERR bursts: written with INCR first, then unchanged.
  task fill_host_words(output logic [63:0] want[$]);
    logic [7:0] strb[$];
    logic [1:0] resp;
    bit         aborted;
    want.delete();
    for (int i = 0; i < 16; i++) begin
      want.push_back({$urandom, $urandom});
      strb.push_back(8'hff);
    end
    env.host.write_burst(cfg.slv_spm(cfg.spm_host() + 32'h40), 3, 15, want, strb, resp, aborted);
    env.expect_resp("INCR write of the host words", resp, 2'b00);
  endtask

  task check_host_words(logic [63:0] want[$]);
    logic [63:0] got[$];
    logic [1:0]  rresp[$];
    bit          aborted;
    env.host.read_burst(cfg.slv_spm(cfg.spm_host() + 32'h40), 3, 15, got, rresp, aborted);
    env.rpt.check(got.size() == 16, $sformatf("host words read back: %0d beats", got.size()));
    foreach (got[i]) begin
      env.expect_resp($sformatf("host word %0d read back", i), rresp[i], 2'b00);
      env.rpt.check(got[i] === want[i], $sformatf(
                    "host word %0d after the SLVERR bursts: %h, expected %h (unchanged)", i,
                    got[i], want[i]));
    end
  endtask

  task host_bursts();
    logic [63:0] want[$];
    fill_host_words(want);
    foreach (targets[i]) begin
      bursts_to(targets[i], 2'b00, 3, 0);
      bursts_to(targets[i], 2'b00, 2, 3);
      bursts_to(targets[i], 2'b00, 3, 15);
      bursts_to(targets[i], 2'b10, 3, 1);
      bursts_to(targets[i], 2'b10, 2, 7);
      bursts_to(targets[i], 2'b10, 3, 15);
    end
    check_host_words(want);
    $display("host holes: %0d FIXED and WRAP bursts to %0d targets", bursts, targets.size());
  endtask

  virtual task body();
    env.boot();
    fork
      host_bursts();
      env.wait_cores();
    join
  endtask
endclass
