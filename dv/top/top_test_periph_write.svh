// top_test_periph_write: the cores write the cluster's registers through the core view, and the
// cluster model checks the result. Every core runs a program with a unit part (top_unit.h):
// top_periph_write.c (test periph_write: word, halfword and byte writes to cluster control,
// the redundancy, recovery and fabric pages and the alias page, read back by the program) or
// top_driver.c (test driver: the register driver of sw/ on the cluster's own registers).
// While the cores run, every committed store of a core to a register page that the cluster
// model holds itself (cluster control, redundancy unit, recovery unit, DMA, fabric,
// scratchpad counters) is applied to the model as a write of the same bytes, and the model
// must answer it OKAY (the store committed without a fault); the accesses to the event,
// interrupt-controller and work-queue pages and the alias page are compared with the unit
// models by the unit monitor, the alias page decoded to the requesting core's own registers.
// The host stays idle meanwhile. At the end the host reads every register of every page
// through the slave port, each value predicted by the model (the unit pages by the unit
// models), so that every value a core left (and every register it must not have changed) is
// checked.
// +periph_push=1 (test driver): before boot the host enables queue 1 and pushes one descriptor
// per core (low word the serial 1 .. cores, high word 0xD1 << 24 | serial); each core pops
// one.
class top_test_periph_write extends top_unit_base;
  localparam logic [31:0] PeriphBase = 32'h1020_0000;
  localparam logic [31:0] PeriphEnd = 32'h1030_0000;
  localparam int unsigned PushQueue = 1;

  chandle      model;
  bit          push;
  int unsigned applied   [16];
  int unsigned unit_stores;
  bit          replaying;

  function new(top_cfg cfg);
    super.new(cfg);
    model = env.host_sb.model;
    push  = 1'b0;
    void'($value$plusargs("periph_push=%d", push));
    foreach (applied[p]) applied[p] = 0;
    unit_stores = 0;
  endfunction

  // Pages whose registers the unit models hold (compared by the unit monitor at the units'
  // ports), and the alias page.
  static function bit unit_page(int page);
    return (page == int'(dl_pkg::PageEvent)) || (page == int'(dl_pkg::PageIrqCtrl)) ||
        (page == int'(dl_pkg::PageWq)) || (page == 'hF);
  endfunction

  // One committed store of a core to the peripheral region, applied to the model as a host
  // write of the same bytes (one 32-bit transfer on its lane of the 64-bit bus).
  function void apply_store(int unsigned core, dl_pkg::dl_trace_t t);
    logic [31:0] slv;
    int unsigned nbytes;
    logic [31:0] data;
    logic [ 3:0] strb;
    int          page;
    int          resp;
    slv    = t.mem_addr - 32'h1000_0000;
    page   = int'(t.mem_addr[15:12]);
    nbytes = $countones(t.mem_be);
    if (unit_page(page)) begin
      unit_stores++;
      return;
    end
    data = (nbytes >= 4) ? t.mem_wdata : (t.mem_wdata & ((32'd1 << (8 * nbytes)) - 1));
    data = data << (8 * t.mem_addr[1:0]);
    strb = 4'(((1 << nbytes) - 1) << t.mem_addr[1:0]);
    void'(dl_cluster_model_begin(model, 1'b1, longint'({slv[31:2], 2'b00}), 0, 2, 1, 0));
    dl_cluster_model_write_beat(model, 0, longint'({data, data}),
                                slv[2] ? int'({strb, 4'h0}) : int'({4'h0, strb}));
    resp = dl_cluster_model_write_resp(model);
    env.rpt.check(resp == 0, $sformatf(
                  "core%0d: store to %h (%0d bytes, %h) committed, the model answers %0d", core,
                  t.mem_addr, nbytes, t.mem_wdata, resp));
    applied[page]++;
  endfunction

  task replay(int unsigned core);
    forever begin
      @(negedge env.mon[core].vif.clk_i);
      if (!replaying || (env.mon[core].vif.rst_ni !== 1'b1)) continue;
      for (int s = 0; s < 2; s++) begin
        dl_pkg::dl_trace_t t;
        t = env.mon[core].vif.trace[s];
        if ((t.valid === 1'b1) && !t.trap && t.mem_we && (t.mem_addr >= PeriphBase) &&
            (t.mem_addr < PeriphEnd)) begin
          apply_store(core, t);
        end
      end
    end
  endtask

  task push_descriptors();
    logic [31:0] qcfg;
    logic [ 1:0] resp;
    bit          aborted;
    qcfg = {8'h0, 8'((1 << cfg.num_cores) - 1), 16'h0111};
    reg_write(dl_pkg::PageWq, 12'h100 + 12'(32 * PushQueue), qcfg);
    for (int unsigned i = 1; i <= cfg.num_cores; i++) begin
      env.host.write(64'h21_0000 + 64'(32'h200 * PushQueue), 3, {8'hD1, 24'(i), 32'(i)}, resp,
                     aborted);
      env.rpt.check((resp == 2'b00) && !aborted, $sformatf("push %0d answered %0d", i, resp));
    end
  endtask

  task read_all();
    logic [31:0] v;
    logic [ 1:0] resp;
    for (int page = 0; page < 16; page++) begin
      if (!dl_cluster_model_page_present(model, page)) continue;
      for (int i = 0; i < dl_cluster_model_num_regs(model, page); i++) begin
        env.host.read32(cfg.slv_reg(dl_pkg::dl_page_e'(page), 12'(dl_cluster_model_reg_offset(
                        model, page, i))), v, resp);
      end
    end
  endtask

  virtual task body();
    int unsigned lanes_before;
    int unsigned total;
    replaying = 1'b0;
    foreach (env.mon[c]) begin
      automatic int unsigned k = c;
      fork
        replay(k);
      join_none
    end
    if (push) push_descriptors();
    env.boot();
    // the host is idle from here until every core has ended
    replaying = 1'b1;
    env.wait_cores();
    cycles(200);
    replaying = 1'b0;
    lanes_before = env.host_sb.regs_checked + env.unit_mon.host_compared;
    read_all();
    total = 0;
    foreach (applied[p]) total += applied[p];
    $display("core stores: %0d applied to the model (cluster control %0d, %s %0d)",
             total, applied[0], "other pages", total - applied[0]);
    $display("core stores: %0d to the unit pages and the alias page", unit_stores);
    env.rpt.check(applied[int'(dl_pkg::PageClusterCtrl)] > 0,
                  "no core store to cluster control was applied to the model");
    env.rpt.check(env.host_sb.regs_checked + env.unit_mon.host_compared > lanes_before + 20,
                  "the final read pass compared fewer than 20 register lanes");
  endtask
endclass
