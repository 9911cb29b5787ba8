// slv_env: the slave-port test environment: the AXI master agent on the fabric side, the lane
// model, the register model and the push model on the core side, the scoreboard and the burst
// generator, both listening to the agent. reset() asserts both resets together at an arbitrary
// time (traffic may be in flight) and releases each at its own clock, in random order.
class slv_env;
  typedef dl_axi_master_pkg::dl_axi_master_txn txn_t;

  slv_cfg                                tcfg;
  slv_ref                                rf;
  virtual dl_axi_if                      axi;
  virtual slv_core_if                    cif;
  dl_axi_master_pkg::dl_axi_master_cfg   acfg;
  dl_axi_master_pkg::dl_axi_master_agent agent;
  slv_scoreboard                         sb;
  slv_seq                                seq;
  slv_lane_model                         lane;
  slv_reg_model                          regm;
  slv_push_model                         pushm;
  logic [15:0][1:0]                      axqos_map;
  int unsigned                           resets;

  function new(slv_cfg tcfg, virtual dl_axi_if axi, virtual slv_core_if cif,
               logic [15:0] page_present, bit push_present);
    this.tcfg = tcfg;
    this.axi  = axi;
    this.cif  = cif;
    rf        = new(tcfg.cfg, page_present, push_present);
    acfg      = new();
    acfg.name        = "axi_master";
    acfg.data_bytes  = tcfg.cfg.SlvDataBits / 8;
    acfg.id_bits     = tcfg.cfg.SlvIdBits;
    acfg.max_writes  = tcfg.max_out;
    acfg.max_reads   = tcfg.max_out;
    acfg.aw_gap_pct  = tcfg.gap_pct;
    acfg.w_gap_pct   = tcfg.gap_pct;
    acfg.ar_gap_pct  = tcfg.gap_pct;
    acfg.b_ready_pct = tcfg.ready_pct;
    acfg.r_ready_pct = tcfg.ready_pct;
    acfg.w_before_aw = tcfg.w_before_aw;
    agent     = new(axi, acfg);
    sb        = new(tcfg, rf);
    sb.init_known = !tcfg.use_spm;
    seq       = new(tcfg, rf);
    lane      = new(cif, tcfg, sb);
    regm      = new(cif, tcfg, sb);
    pushm     = new(cif, tcfg, sb);
    agent.add_listener(sb);
    agent.add_listener(seq);
    for (int q = 0; q < 16; q++) begin
      axqos_map[q] = 2'($urandom());
    end
    sb.axqos_map = axqos_map;
    resets       = 0;
  endfunction

  task start();
    cif.rst_n     = 1'b0;
    cif.rst_fab_n = 1'b0;
    cif.use_spm   = tcfg.use_spm;
    cif.axqos_map = axqos_map;
    fork
      agent.run();
      lane.run();
      regm.run();
      pushm.run();
    join_none
  endtask

  task reset();
    // assertion at any time of either clock
    #(real'($urandom_range(2999, 1)) / 1000.0);
    cif.rst_n     = 1'b0;
    cif.rst_fab_n = 1'b0;
    repeat (4) @(negedge cif.clk_i);
    repeat (4) @(negedge axi.clk_i);
    sb.port_reset();
    if ($urandom_range(1)) begin
      @(negedge axi.clk_i);
      cif.rst_fab_n = 1'b1;
      repeat ($urandom_range(3)) @(negedge cif.clk_i);
      cif.rst_n = 1'b1;
    end else begin
      @(negedge cif.clk_i);
      cif.rst_n = 1'b1;
      repeat ($urandom_range(3)) @(negedge axi.clk_i);
      cif.rst_fab_n = 1'b1;
    end
    repeat (4) @(negedge cif.clk_i);
    repeat (4) @(negedge axi.clk_i);
    sb.resync(lane, regm);
    resets++;
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(negedge axi.clk_i);
  endtask

  function void report();
    $display("%s", agent.stats());
    sb.summary();
    $display("lanes: write grants %0d/%0d, read grants %0d/%0d; register accesses %0d; %s",
             lane.wr_grants[0], lane.wr_grants[1], lane.rd_grants[0], lane.rd_grants[1],
             regm.accesses, $sformatf("%0d resets under traffic, %0d generator retries",
                                      resets, seq.retries));
    $display("pushes: %0d, %0d of them answered dropped", pushm.pushes, pushm.dropped);
  endfunction
endclass
