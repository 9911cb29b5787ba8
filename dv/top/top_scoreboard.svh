// top_scoreboard: compares every host burst on the slave port with the cluster model (C++ over
// DPI, dv/model/cluster_model.h): the response of every burst and beat, every read byte the
// model knows (scratchpad image, register values from the documents, bounds for counters), and
// the host interrupt level after each burst. It listens to the host's AXI master agent and
// applies bursts in the order they complete. A burst that overlaps a write in time is applied
// but its read data are not compared, and the scratchpad bytes of an overlapping write are
// forgotten (their order is unknown). A reset resets the model's registers; a write cut by it
// forgets its bytes. Core stores: when the first core is enabled, every byte that the Spike
// traces of the environment's monitors store (helpers of the groups formed then excluded) and
// the shared AMO word are forgotten; cores_done() enters Spike's final values into the image
// for the end-of-run check. Lockstep faults are not predicted: once a
// fault output is seen set, the model stops comparing the fault state (until the next reset).

import "DPI-C" function chandle dl_cluster_model_create(
  int num_cores,
  int num_banks,
  int bank_words,
  int num_classes,
  int dma_channels,
  int dma_word_ports,
  int num_queues,
  int l1_mshrs,
  int l1_ways,
  int l1_bytes,
  int l0_bytes,
  int mst_data_bits,
  int fault_log_depth,
  int pages_present,
  int fault_mode_reject
);
import "DPI-C" function void dl_cluster_model_reset(chandle h);
import "DPI-C" function int dl_cluster_model_begin(
  chandle h,
  bit is_write,
  longint addr,
  int len,
  int size,
  int burst,
  int qos
);
import "DPI-C" function void dl_cluster_model_write_beat(
  chandle h,
  int beat,
  longint data,
  int strb
);
import "DPI-C" function int dl_cluster_model_write_resp(chandle h);
import "DPI-C" function int dl_cluster_model_read_beat(
  chandle h,
  int beat
);
import "DPI-C" function void dl_cluster_model_lane(
  chandle h,
  int lane,
  output int value,
  output int mask,
  output bit range,
  output int lo,
  output int hi
);
import "DPI-C" function string dl_cluster_model_lane_name(
  chandle h,
  int lane
);
import "DPI-C" function string dl_cluster_model_observe(
  chandle h,
  int lane,
  int value
);
import "DPI-C" function bit dl_cluster_model_irq_host(chandle h);
import "DPI-C" function bit dl_cluster_model_irq_host_known(chandle h);
import "DPI-C" function void dl_cluster_model_set_faults_unknown(chandle h);
import "DPI-C" function bit dl_cluster_model_cores_started(chandle h);
import "DPI-C" function void dl_cluster_model_set_overlap(chandle h);
import "DPI-C" function void dl_cluster_model_spm_write(
  chandle h,
  int addr,
  int value
);
import "DPI-C" function void dl_cluster_model_spm_forget(
  chandle h,
  int addr
);
import "DPI-C" function bit dl_cluster_model_spm_read(
  chandle h,
  int addr,
  output int value
);
import "DPI-C" function bit dl_cluster_model_page_present(
  chandle h,
  int page
);
import "DPI-C" function int dl_cluster_model_num_regs(
  chandle h,
  int page
);
import "DPI-C" function int dl_cluster_model_reg_offset(
  chandle h,
  int page,
  int index
);
import "DPI-C" function int dl_cluster_model_reg_access(
  chandle h,
  int page,
  int index
);
import "DPI-C" function int dl_cluster_model_reg_writable(
  chandle h,
  int page,
  int index
);
import "DPI-C" function string dl_cluster_model_reg_name(
  chandle h,
  int page,
  int index
);

import "DPI-C" function int dl_cluster_model_helpers(chandle h);

typedef class top_env;

class top_scoreboard extends dl_axi_master_pkg::dl_axi_master_listener;
  // Register pages with a target at the top level (registers document; the redundancy unit's
  // page since dl_hmr is part of dl_cluster, the rapid recovery unit's since dl_recovery is,
  // the DMA page since dl_dma is). +reg_pages=<hex> overrides.
  localparam logic [15:0] PagesPresent = 16'h01C7;
  // dl_hmr's fault-log depth (redundancy document, parameter FaultLogDepth, default 8).
  localparam int unsigned FaultLogDepth = 8;

  top_cfg cfg;
  top_env env;
  virtual top_ctrl_if ctrl;
  dl_common_tb_pkg::dl_tb_report rpt;
  chandle model;
  logic [15:0] pages;
  dl_axi_master_pkg::dl_axi_master_txn open_q[$];
  bit overlapped[int unsigned];  // by serial
  int unsigned bytes_of[int unsigned];  // read bytes compared, by serial
  bit irq_expect;
  bit irq_settling;
  bit cores_forgotten;
  // Spike's scratchpad stores (core view) and the shared word's part per core
  byte unsigned spike_spm[logic [31:0]];
  logic [31:0] shared_addr;
  logic [31:0] shared_sum;
  bit shared_base_known;
  logic [31:0] shared_base;
  // statistics
  int unsigned bursts;
  int unsigned beats_checked;
  int unsigned bytes_checked;
  int unsigned regs_checked;
  int unsigned not_compared;

  function new(top_cfg cfg, top_env env);
    dl_pkg::dl_cfg_t c;
    this.cfg = cfg;
    this.env = env;
    this.ctrl = env.ctrl;
    c = cfg.cfg;
    rpt = new("scoreboard");
    // the event unit's and the work queues' pages where dl_cluster has them (top_unit_if)
    pages = PagesPresent | ((top_vifs::unit_if != null) ? top_vifs::unit_if.pages : 16'h0);
    void'($value$plusargs("reg_pages=%h", pages));
    model = dl_cluster_model_create(
      c.NumCores,
      c.NumBanks,
      c.BankWords,
      c.NumClasses,
      c.DmaChannels,
      c.DmaWordPorts,
      c.NumQueues,
      c.L1Mshrs,
      c.L1Ways,
      c.L1Bytes,
      c.L0Bytes,
      c.MstDataBits,
      FaultLogDepth,
      int'(pages),
      int'(dl_pkg::FaultModeReject)
    );
    irq_expect = 1'b0;
    irq_settling = 1'b0;
    cores_forgotten = 1'b0;
    shared_addr = cfg.spm_shared();
    shared_sum = '0;
  endfunction

  // Spike's traces of the cores that run their own stream (every core but the helpers of the
  // groups formed when the cores are enabled, whose monitors follow their main core): their
  // scratchpad stores (as the expected memory keeps them) and the last value each stores to the
  // shared word, which is that core's sum of increments (Spike runs the core alone, from a
  // zeroed shared word).
  function void refresh_spike();
    logic [31:0] helpers;
    helpers = 32'(dl_cluster_model_helpers(model));
    spike_spm.delete();
    shared_sum = '0;
    foreach (env.mon[c]) begin
      top_mem_ref ref_mem;
      logic [31:0] last;
      if (helpers[c]) continue;
      ref_mem = new(shared_addr);
      ref_mem.add_trace(env.mon[c].sb.expected);
      last = '0;
      foreach (env.mon[c].sb.expected[i]) begin
        dl_core_commit_rec r;
        r = env.mon[c].sb.expected[i];
        if (!r.trap && r.mem_we && (r.mem_addr == shared_addr)) last = r.mem_wdata;
      end
      shared_sum += last;
      foreach (ref_mem.spm[a]) begin
        // the scratchpad only (a store elsewhere below the fabric is not in the image)
        if ((a >= dl_pkg::SpmBase) && (a < dl_pkg::SpmBase + 32'(cfg.spm_bytes))) begin
          spike_spm[a] = ref_mem.spm[a];
        end
      end
    end
  endfunction

  function int spm_offset(logic [31:0] core_addr);
    return int'(core_addr - dl_pkg::SpmBase);
  endfunction

  // The model's byte at a core-view scratchpad address; 0 if the model does not know it.
  function bit spm_known(logic [31:0] core_addr, output byte unsigned value);
    int v;
    bit known;
    known = dl_cluster_model_spm_read(model, spm_offset(core_addr), v);
    value = 8'(v);
    return known;
  endfunction

  function int unsigned checked_bytes(int unsigned serial);
    return bytes_of.exists(serial) ? bytes_of[serial] : 0;
  endfunction

  // First enable of a core: what the cores store is unknown until they are done.
  function void forget_core_stores();
    int v;
    shared_base_known = dl_cluster_model_spm_read(model, spm_offset(shared_addr), v);
    for (int b = 1; b < 4; b++) begin
      int vb;
      shared_base_known &= dl_cluster_model_spm_read(model, spm_offset(shared_addr) + b, vb);
      v |= (vb & 'hff) << (8 * b);
    end
    shared_base = 32'(v);
    refresh_spike();
    foreach (spike_spm[a]) dl_cluster_model_spm_forget(model, spm_offset(a));
    for (int b = 0; b < 4; b++) dl_cluster_model_spm_forget(model, spm_offset(shared_addr) + b);
    cores_forgotten = 1'b1;
  endfunction

  // Every core has ended: Spike's stores, and the shared word as the host left it plus every
  // core's increments, enter the model's image.
  function void cores_done();
    logic [31:0] total;
    foreach (spike_spm[a]) dl_cluster_model_spm_write(model, spm_offset(a), int'(spike_spm[a]));
    if (shared_base_known) begin
      total = shared_base + shared_sum;
      for (int b = 0; b < 4; b++) begin
        dl_cluster_model_spm_write(model, spm_offset(shared_addr) + b, int'(total[8*b+:8]));
      end
    end
  endfunction

  // Watches the cluster reset (the model follows it) and the fault outputs.
  task run();
    bit in_reset;
    bit faults_seen;
    in_reset    = 1'b0;
    faults_seen = 1'b0;
    forever begin
      @(negedge ctrl.clk_core_i);
      if (ctrl.rst_n !== 1'b1) begin
        if (!in_reset) begin
          dl_cluster_model_reset(model);
          irq_expect      = 1'b0;
          irq_settling    = 1'b0;
          faults_seen     = 1'b0;
          cores_forgotten = 1'b0;
        end
        in_reset = 1'b1;
      end else begin
        in_reset = 1'b0;
        if ((ctrl.fault_valid !== '0) && !faults_seen) begin
          faults_seen = 1'b1;
          dl_cluster_model_set_faults_unknown(model);
          $display("[%0t] scoreboard: fault output set, fault state no longer predicted", $time);
        end
      end
    end
  endtask

  // Whether the host interrupt level seen now is the one the model expects (true while a
  // register write settles or while the level is not predicted).
  // The event unit's and the work queues' sources change the level between host bursts: a
  // level the model held in the last cycles (the unit monitor's history) is also right.
  function bit irq_ok(logic level);
    if (irq_settling || !dl_cluster_model_irq_host_known(model)) return 1'b1;
    if ((env.unit_mon != null) && env.unit_mon.irq_recent(level)) return 1'b1;
    return level === irq_expect;
  endfunction

  function bit is_register(dl_axi_master_pkg::dl_axi_master_txn t);
    logic [23:0] off;
    off = t.addr[23:0];
    return (off >= 24'(dl_pkg::SlvPeriphOffset)) && (off < 24'h30_0000);
  endfunction

  virtual function void addr_accepted(dl_axi_master_pkg::dl_axi_master_txn t);
    foreach (open_q[i]) begin
      if (open_q[i].is_write || t.is_write) begin
        overlapped[open_q[i].serial] = 1'b1;
        overlapped[t.serial] = 1'b1;
        dl_cluster_model_set_overlap(model);
      end
    end
    open_q.push_back(t);
    if (t.is_write && is_register(t)) irq_settling = 1'b1;
  endfunction

  function void close(dl_axi_master_pkg::dl_axi_master_txn t);
    foreach (open_q[i]) begin
      if (open_q[i].serial == t.serial) begin
        open_q.delete(i);
        break;
      end
    end
  endfunction

  // The bytes of a write burst's beats, forgotten (aborted or overlapping writes).
  function void forget_burst(dl_axi_master_pkg::dl_axi_master_txn t);
    logic [63:0] a;
    if (t.addr[23:0] >= 24'(cfg.spm_bytes)) return;
    for (int unsigned i = 0; i <= t.len; i++) begin
      a = t.beat_addr(i);
      for (int b = 0; b < 8; b++) begin
        dl_cluster_model_spm_forget(model, int'({a[23:3], 3'(b)}));
      end
    end
  endfunction

  virtual function void aborted(dl_axi_master_pkg::dl_axi_master_txn t);
    close(t);
    if (t.is_write) forget_burst(t);
  endfunction

  virtual function void completed(dl_axi_master_pkg::dl_axi_master_txn t);
    bit ovl;
    close(t);
    ovl = overlapped.exists(t.serial);
    bursts++;
    if (t.is_write) check_write(t, ovl);
    else check_read(t, ovl);
    if (dl_cluster_model_cores_started(model) && !cores_forgotten) forget_core_stores();
    if (open_q.size() == 0) begin
      // registered outputs have settled long before the response crossed back
      irq_expect   = dl_cluster_model_irq_host(model);
      irq_settling = 1'b0;
      rpt.check(
        irq_ok(ctrl.irq_host), $sformatf(
        "after %s: irq_host_o %b, the model expects %b", t.sprint(), ctrl.irq_host, irq_expect));
    end
  endfunction

  function void check_write(dl_axi_master_pkg::dl_axi_master_txn t, bit ovl);
    int want;
    want = dl_cluster_model_begin(model, 1'b1, longint'(t.addr), int'(t.len), int'(t.size),
                                  int'(t.burst), int'(t.qos));
    for (int unsigned i = 0; i <= t.len; i++) begin
      dl_cluster_model_write_beat(model, int'(i), longint'(t.wdata[i][63:0]),
                                  int'(t.wstrb[i][7:0]));
    end
    want = dl_cluster_model_write_resp(model);
    rpt.check(t.bresp === 2'(want), $sformatf(
              "%s: BRESP %0d, the model expects %0d", t.sprint(), t.bresp, want));
    if (ovl) forget_burst(t);
  endfunction

  function void check_read(dl_axi_master_pkg::dl_axi_master_txn t, bit ovl);
    int unsigned nbytes;
    nbytes = 0;
    void'(dl_cluster_model_begin(
      model, 1'b0, longint'(t.addr), int'(t.len), int'(t.size), int'(t.burst), int'(t.qos)
    ));
    rpt.check(t.rdata.size() == t.len + 1, $sformatf("%s: %0d R beats", t.sprint(), t.rdata.size()
              ));
    for (int unsigned i = 0; (i <= t.len) && (i < t.rdata.size()); i++) begin
      int want;
      want = dl_cluster_model_read_beat(model, int'(i));
      rpt.check(t.rresp[i] === 2'(want), $sformatf(
                "%s beat %0d: RRESP %0d, the model expects %0d", t.sprint(), i, t.rresp[i], want));
      beats_checked++;
      for (int l = 0; l < 2; l++) begin
        logic [31:0] got;
        int value;
        int mask;
        int lo;
        int hi;
        bit range;
        string msg;
        got = t.rdata[i][32*l+:32];
        dl_cluster_model_lane(model, l, value, mask, range, lo, hi);
        if (ovl) begin
          if (mask != 0) not_compared++;
          continue;
        end
        if (mask == 0) continue;
        if (range) begin
          rpt.check(((got & mask) >= 32'(lo)) && ((got & mask) <= 32'(hi)), $sformatf(
                    "%s beat %0d lane %0d (%s): %h, the model expects %h .. %h",
                    t.sprint(),
                    i,
                    l,
                    dl_cluster_model_lane_name(
                      model, l
                    ),
                    got,
                    lo,
                    hi
                    ));
        end else begin
          rpt.check((got & mask) == (32'(value) & mask), $sformatf(
                    "%s beat %0d lane %0d (%s): %h, the model expects %h (mask %h)",
                    t.sprint(),
                    i,
                    l,
                    dl_cluster_model_lane_name(
                      model, l
                    ),
                    got,
                    value,
                    mask
                    ));
        end
        if (is_register(t)) regs_checked++;
        for (int b = 0; b < 4; b++) if (mask[8*b+:8] != 0) nbytes++;
        msg = dl_cluster_model_observe(model, l, int'(got));
        if (msg != "") rpt.error($sformatf("%s beat %0d lane %0d: %s", t.sprint(), i, l, msg));
      end
    end
    bytes_of[t.serial] = nbytes;
    bytes_checked += nbytes;
  endfunction

  function string stats();
    string s;
    s = $sformatf("scoreboard: %0d host bursts compared with the model, %0d read beats, ", bursts,
                  beats_checked);
    return {
      s,
      $sformatf(
        "%0d read bytes, %0d register lanes, %0d overlapping lanes not compared",
        bytes_checked,
        regs_checked,
        not_compared
      )
    };
  endfunction
endclass
