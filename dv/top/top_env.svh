// top_env: the top-level environment: the AXI memory agent on the master port (fabric memory,
// loaded with every core's program), the AXI master agent on the slave port (the host, through
// top_host), one commit monitor per core with Spike's trace, the memory expected from Spike, a
// cycle watchdog and the checks of the cluster outputs. The steps that every test shares:
// reset, boot through cluster control, wait for every core's exit, and the end-of-run checks.
class top_env;
  top_cfg                                cfg;
  virtual top_ctrl_if                    ctrl;
  dl_axi_agent_pkg::dl_axi_mem_cfg       mem_cfg;
  dl_axi_agent_pkg::dl_axi_mem_agent     mem;
  dl_axi_master_pkg::dl_axi_master_cfg   host_cfg;
  dl_axi_master_pkg::dl_axi_master_agent host_agent;
  top_host                               host;
  top_core_monitor                       mon[$];
  top_mem_ref                            ref_mem;
  top_coverage                           cov;
  top_scoreboard                         host_sb;
  top_irq_agent                          irq;
  top_unit_monitor                       unit_mon;
  dl_common_tb_pkg::dl_tb_report         rpt;
  bit                                    in_reset;
  // Group slots whose fault output a test expects to rise, and whether it checks the host
  // interrupt itself (tests that inject upsets).
  logic        [dl_pkg::MaxCores/2-1:0] fault_allowed;
  bit                                    irq_allowed;

  // Cluster-control register offsets (registers document, page 0x0).
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegConfig0 = 12'h008;
  localparam logic [11:0] RegConfig1 = 12'h00C;
  localparam logic [11:0] RegFetchEn = 12'h010;
  localparam logic [11:0] RegFabUpper = 12'h018;
  localparam logic [11:0] RegCoreClass = 12'h024;
  localparam logic [11:0] RegBootAddr0 = 12'h040;

  function new(top_cfg cfg);
    this.cfg = cfg;
    ctrl     = top_vifs::ctrl;
    rpt      = new("top_env");
    mem_cfg            = new("fabric_mem");
    mem_cfg.data_bytes = cfg.cfg.MstDataBits / 8;
    mem_cfg.id_bits    = cfg.cfg.MstIdBits;
    mem_cfg.addr_bits  = cfg.cfg.AxiAddrBits;
    mem_cfg.max_len    = cfg.cfg.MaxBurstBeats - 1;
    mem_cfg.set_latency(2, cfg.mem_lat_max);
    mem_cfg.set_backpressure(cfg.mem_ready_pct, cfg.mem_gap_pct);
    mem_cfg.reorder        = cfg.mem_reorder;
    mem_cfg.interleave_pct = cfg.mem_interleave_pct;
    mem = new(top_vifs::mst, mem_cfg);
    host_cfg            = new();
    host_cfg.name       = "host_axi";
    host_cfg.data_bytes = cfg.cfg.SlvDataBits / 8;
    host_cfg.id_bits    = cfg.cfg.SlvIdBits;
    host_cfg.max_writes = 4;
    host_cfg.max_reads  = 4;
    host_cfg.b_ready_pct = 80;
    host_cfg.r_ready_pct = 80;
    host_agent = new(top_vifs::slv, host_cfg);
    host       = new(host_agent, top_vifs::slv);
    ref_mem    = new(cfg.spm_shared());
    cov        = new(cfg);
    host_agent.add_listener(cov);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      string       base;
      logic [31:0] tohost;
      top_core_monitor m;
      base   = $sformatf("%s/core%0d", cfg.prog, c);
      tohost = read_tohost({base, ".plusargs"});
      load_hex({base, ".fabric.hex"}, dl_pkg::FabricBase);
      // +no_spike: the programs have no Spike trace (their tests compare none)
      m = new(c, top_vifs::trace[c], ctrl, tohost, cfg.spm_shared(),
              $test$plusargs("no_spike") ? "" : {base, ".exp"},
              $sformatf("%s/core%0d.rtl.log", cfg.out, c));
      mon.push_back(m);
      ref_mem.add_trace(m.sb.expected);
    end
    // every host burst is compared with the cluster model
    host_sb = new(cfg, this);
    host_agent.add_listener(host_sb);
    host.sb = host_sb;
    irq     = new(ctrl);
    unit_mon = new(cfg, top_vifs::unit_if, host_sb.model);
    in_reset      = 1'b1;
    fault_allowed = '0;
    irq_allowed   = 1'b0;
  endfunction

  function logic [31:0] read_tohost(string file);
    int          fd;
    logic [31:0] value;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      rpt.error({"cannot open ", file});
      return '0;
    end
    if ($fscanf(fd, "+tohost=%h", value) != 1) rpt.error({"no tohost in ", file});
    $fclose(fd);
    return value;
  endfunction

  // The address of a tb_ symbol of core's program (from its .plusargs file); a missing symbol
  // is an error.
  function logic [31:0] prog_symbol(int unsigned core, string name);
    int          fd;
    string       line;
    string       key;
    logic [31:0] value;
    key = {"+", name, "="};
    fd  = $fopen($sformatf("%s/core%0d.plusargs", cfg.prog, core), "r");
    if (fd == 0) begin
      rpt.error($sformatf("core%0d: cannot open the program's plusargs", core));
      return '0;
    end
    while ($fgets(line, fd) > 0) begin
      if ((line.len() > key.len()) && (line.substr(0, key.len() - 1) == key) &&
          ($sscanf(line.substr(key.len(), line.len() - 1), "%h", value) == 1)) begin
        $fclose(fd);
        return value;
      end
    end
    $fclose(fd);
    rpt.error($sformatf("core%0d: no symbol %s in the program", core, name));
    return '0;
  endfunction

  // Leaves the commits of core's program with a PC in [lo, hi) out of the Spike comparison: the
  // core's are skipped and Spike's records of that range are removed (a part whose reference
  // run differs from the core's by design; its stores stay in the expected memory).
  function void skip_range(int unsigned core, logic [31:0] lo, logic [31:0] hi);
    dl_core_commit_rec kept[$];
    int unsigned       removed;
    removed = 0;
    foreach (mon[core].sb.expected[i]) begin
      if ((mon[core].sb.expected[i].pc >= lo) && (mon[core].sb.expected[i].pc < hi)) begin
        removed++;
      end else begin
        kept.push_back(mon[core].sb.expected[i]);
      end
    end
    mon[core].sb.expected = kept;
    mon[core].sb.skip_lo  = lo;
    mon[core].sb.skip_hi  = hi;
    rpt.check(removed > 0, $sformatf("core%0d: no Spike record in %h..%h", core, lo, hi));
  endfunction

  // A $readmemh file of 32-bit words (with @word-offset lines) into the fabric memory image.
  function void load_hex(string file, logic [31:0] base);
    int          fd;
    string       line;
    logic [31:0] index;
    logic [31:0] word;
    int unsigned words;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      rpt.error({"cannot open ", file});
      return;
    end
    index = 0;
    words = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() < 2) continue;
      if (line.substr(0, 0) == "@") begin
        void'($sscanf(line, "@%h", index));
      end else if ($sscanf(line, "%h", word) == 1) begin
        for (int b = 0; b < 4; b++) begin
          mem.image.write_byte(64'(base + 4 * index + b), word[8*b+:8]);
        end
        index++;
        words++;
      end
    end
    $fclose(fd);
    rpt.check(words > 0, {"program image ", file, " is empty"});
  endfunction

  task watchdog();
    while (ctrl.cycle < cfg.max_cycles) @(posedge ctrl.clk_core_i);
    foreach (mon[c]) begin
      $display("core%0d: done %0d, %0d commits compared, %0d retired", c, mon[c].done,
               mon[c].sb.index, mon[c].retired);
    end
    dl_common_tb_pkg::dl_tb_report::timeout($sformatf("%0d core cycles", cfg.max_cycles));
  endtask

  // Cluster outputs that must stay quiet: no fault (no redundancy unit yet), and the host
  // interrupt at the level the cluster model expects (outside the settling of a register write).
  task output_checker();
    forever begin
      @(negedge ctrl.clk_core_i);
      if (ctrl.rst_n !== 1'b1) continue;
      if ((ctrl.fault_valid & ~fault_allowed) !== '0) begin
        rpt.error($sformatf("cycle %0d: fault_valid_o = %b", ctrl.cycle, ctrl.fault_valid));
      end
      if (!irq_allowed && !host_sb.irq_ok(ctrl.irq_host)) begin
        rpt.error($sformatf("cycle %0d: irq_host_o = %b", ctrl.cycle, ctrl.irq_host));
      end
    end
  endtask

  task start();
    fork
      mem.run();
      host_agent.run();
      watchdog();
      output_checker();
      host_sb.run();
      unit_mon.run();
    join_none
    foreach (mon[c]) begin
      automatic int unsigned k = c;
      fork
        mon[k].run();
      join_none
    end
    // the coverage processes leave the test's random stream as it was without them
    begin
      string rand_state;
      rand_state = process::self().get_randstate();
      fork
        cov.run();
      join_none
      process::self().set_randstate(rand_state);
    end
  endtask

  // Asserts rst_ni for the given number of core cycles, then waits for the cluster to leave it.
  task reset_cluster(int unsigned cycles);
    in_reset   = 1'b1;
    ctrl.rst_n = 1'b0;
    repeat (cycles) @(posedge ctrl.clk_core_i);
    #0.3;
    ctrl.rst_n = 1'b1;
    repeat (8) @(posedge ctrl.clk_core_i);
    in_reset = 1'b0;
  endtask

  task expect_resp(string what, logic [1:0] got, logic [1:0] want);
    rpt.check(got === want, $sformatf("%s: response %0d, expected %0d", what, got, want));
  endtask

  // The host boots the cluster: shared AMO word zeroed, fabric upper address bits set so that
  // the AXI address equals the core address, a boot address per core, then FETCH_EN.
  task boot();
    logic [1:0] resp;
    logic [31:0] value;
    host.write32(cfg.slv_spm(cfg.spm_shared()), 32'h0, resp);
    expect_resp("shared word write", resp, 2'b00);
    host.write32(cfg.slv_reg(dl_pkg::PageClusterCtrl, RegFabUpper), 32'h1, resp);
    expect_resp("FABRIC_UPPER write", resp, 2'b00);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      host.write32(cfg.slv_reg(dl_pkg::PageClusterCtrl, RegBootAddr0 + 12'(4 * c)),
                   cfg.fab_base(c), resp);
      expect_resp($sformatf("BOOT_ADDR[%0d] write", c), resp, 2'b00);
    end
    host.read32(cfg.slv_reg(dl_pkg::PageClusterCtrl, RegFetchEn), value, resp);
    expect_resp("FETCH_EN read", resp, 2'b00);
    rpt.check(value == 0, $sformatf("FETCH_EN before boot reads %h, expected 0", value));
    host.write32(cfg.slv_reg(dl_pkg::PageClusterCtrl, RegFetchEn),
                 32'((64'(1) << cfg.num_cores) - 1), resp);
    expect_resp("FETCH_EN write", resp, 2'b00);
  endtask

  task wait_cores();
    bit all_done;
    all_done = 1'b0;
    while (!all_done) begin
      @(posedge ctrl.clk_core_i);
      all_done = 1'b1;
      foreach (mon[c]) all_done &= mon[c].done;
    end
  endtask

  // End of the run: exit codes, every Spike commit matched, the scratchpad as the cluster model
  // holds it once Spike's stores have entered it (read through the slave port), the shared
  // word's total, the fabric memory as Spike left it.
  task check_end();
    logic [1:0]  resp;
    logic [31:0] value;
    host_sb.cores_done();
    foreach (mon[c]) begin
      rpt.check(mon[c].exit_value == 32'h1,
                $sformatf("core%0d exit value %h (code %0d), expected 1 (pass)", c,
                          mon[c].exit_value, mon[c].exit_value >> 1));
      mon[c].sb.final_check();
      $write("core%0d: %0d commits matched Spike, %0d retired, ", c, mon[c].sb.index,
             mon[c].retired);
      $display("exit at cycle %0d, %0d shared-word values masked", mon[c].done_cycle,
               mon[c].masked);
    end
    check_spm();
    host.read32(cfg.slv_spm(cfg.spm_shared()), value, resp);
    expect_resp("shared word read", resp, 2'b00);
    rpt.check(value == cfg.amo_total(),
              $sformatf("shared AMO word %h, expected %h", value, cfg.amo_total()));
    foreach (ref_mem.fab[a]) begin
      byte unsigned got;
      got = mem.image.read_byte(64'(a));
      rpt.check(got == ref_mem.fab[a],
                $sformatf("fabric byte %h: %h, Spike left %h", a, got, ref_mem.fab[a]));
    end
  endtask

  // Reads every core's scratchpad region (512 bytes from its start) with 64-beat bursts of
  // 8 bytes and compares each byte the cluster model knows (Spike's stores).
  task check_spm();
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      logic [63:0] data[$];
      logic [1:0]  resp[$];
      bit          aborted;
      logic [31:0] base;
      int unsigned compared;
      base     = cfg.spm_own(c);
      compared = 0;
      host.read_burst(cfg.slv_spm(base), 3, 63, data, resp, aborted);
      rpt.check(!aborted && (data.size() == 64),
                $sformatf("scratchpad region of core%0d: %0d beats read", c, data.size()));
      foreach (data[i]) begin
        expect_resp($sformatf("scratchpad read beat %0d of core%0d", i, c), resp[i], 2'b00);
        for (int b = 0; b < 8; b++) begin
          logic [31:0] a;
          byte unsigned want;
          a = base + 32'(8 * i + b);
          if (host_sb.spm_known(a, want)) begin
            compared++;
            rpt.check(data[i][8*b+:8] == want,
                      $sformatf("scratchpad byte %h: %h, the model holds %h", a, data[i][8*b+:8],
                                want));
          end
        end
      end
      rpt.check(compared > 300, $sformatf("core%0d: only %0d scratchpad bytes compared", c,
                                          compared));
    end
  endtask

  function void close();
    foreach (mon[c]) mon[c].close();
    $display("%s", mem.stats());
    $display("%s", host_agent.stats());
    $display("%s", host_sb.stats());
    $display("%s", irq.stats());
    if (unit_mon.present()) begin
      $display("%s", unit_mon.stats());
      rpt.check(!dl_cluster_model_result_missing(host_sb.model),
                "a push beat or a unit-page lane of a host burst had no answer from the port");
    end
  endfunction
endclass
