// top_host_test: while the cores run, the host reads and writes the scratchpad through the slave
// port (random bursts and narrow accesses in its own region, checked against its byte model),
// reads cluster-control registers (values from the registers document and the configuration),
// and accesses holes, pages without a target, the alias page and a register offset without a
// register (DECERR or SLVERR), plus FIXED and WRAP bursts (SLVERR). Then the end checks.
class top_test_host extends top_test_base;
  top_host_traffic traffic;

  function new(top_cfg cfg);
    super.new(cfg);
    traffic = new(cfg, env.host);
  endfunction

  task check_reg(string name, logic [11:0] offset, logic [31:0] want,
                 logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] value;
    logic [1:0]  resp;
    env.host.read32(cfg.slv_reg(dl_pkg::PageClusterCtrl, offset), value, resp);
    env.expect_resp({name, " read"}, resp, 2'b00);
    env.rpt.check((value & mask) == (want & mask),
                  $sformatf("%s reads %h, expected %h (mask %h)", name, value, want, mask));
  endtask

  task check_err(string what, logic [63:0] addr, logic [1:0] want);
    logic [31:0] value;
    logic [1:0]  resp;
    env.host.read32(addr, value, resp);
    env.expect_resp({what, " read"}, resp, want);
    env.host.write32(addr, 32'h5a5a_5a5a, resp);
    env.expect_resp({what, " write"}, resp, want);
  endtask

  task registers();
    dl_pkg::dl_cfg_t c;
    logic [31:0] config0;
    logic [31:0] config1;
    logic [31:0] classes;
    c       = cfg.cfg;
    config0 = 32'(c.NumCores) | (32'(c.L1Mshrs) << 4) | (32'(c.L1Ways) << 8)
            | (32'(c.NumBanks) << 12) | (32'(c.DmaChannels) << 20) | (32'(c.NumQueues) << 24)
            | (32'(c.NumClasses) << 28);
    config1 = 32'(c.MstDataBits / 8) | (32'($clog2(c.L1Bytes)) << 8)
            | (32'($clog2(c.L0Bytes)) << 16) | (32'($clog2(c.BankWords)) << 24);
    classes = '0;
    for (int unsigned i = 0; i < c.NumCores; i++) classes |= 32'(1) << (2 * i);
    check_reg("ID", env.RegId, 32'h444c_4343);
    check_reg("VERSION", env.RegVersion, 32'h0001_0000);
    check_reg("CONFIG0", env.RegConfig0, config0);
    check_reg("CONFIG1", env.RegConfig1, config1);
    check_reg("FETCH_EN", env.RegFetchEn, 32'((64'(1) << c.NumCores) - 1));
    check_reg("FABRIC_UPPER", env.RegFabUpper, 32'h1, 32'h1ff);
    check_reg("CORE_CLASS", env.RegCoreClass, classes, 32'((64'(1) << (2 * c.NumCores)) - 1));
    for (int unsigned i = 0; i < c.NumCores; i++) begin
      check_reg($sformatf("BOOT_ADDR[%0d]", i), env.RegBootAddr0 + 12'(4 * i), cfg.fab_base(i));
    end
  endtask

  task errors();
    logic [63:0] data[$];
    logic [7:0]  strb[$];
    logic [1:0]  resp;
    logic [1:0]  rresp[$];
    bit          aborted;
    // past the scratchpad, below the peripherals
    check_err("scratchpad hole", 64'(cfg.spm_bytes + 64), 2'b11);
    check_err("hole below 16 MiB", 64'h30_0000, 2'b11);
    check_err("DMA offset without a register", cfg.slv_reg(dl_pkg::PageDma, 12'h004), 2'b10);
    check_err("alias page", cfg.slv_reg(dl_pkg::PageCoreAlias, 12'h0), 2'b11);
    check_err("cluster-control offset without a register",
              cfg.slv_reg(dl_pkg::PageClusterCtrl, 12'hffc), 2'b10);
    // FIXED and WRAP bursts into the host region: SLVERR, no access
    for (int i = 0; i < 4; i++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hff);
    end
    env.host.write_burst(cfg.slv_spm(cfg.spm_host() + 32'h40), 3, 3, data, strb, resp, aborted,
                         2'b00);
    env.expect_resp("FIXED write burst", resp, 2'b10);
    env.host.read_burst(cfg.slv_spm(cfg.spm_host() + 32'h40), 3, 3, data, rresp, aborted, 2'b10);
    env.rpt.check(rresp.size() == 4, $sformatf("WRAP read burst: %0d beats", rresp.size()));
    foreach (rresp[i]) env.expect_resp($sformatf("WRAP read beat %0d", i), rresp[i], 2'b10);
  endtask

  virtual task body();
    env.boot();
    fork
      begin
        registers();
        errors();
        traffic.run(80);
        registers();
      end
      env.wait_cores();
    join
    traffic.rpt.check(traffic.bytes_checked > 200,
                      $sformatf("only %0d host bytes read back", traffic.bytes_checked));
    $display("host traffic: %0d writes, %0d reads, %0d bytes checked", traffic.writes,
             traffic.reads, traffic.bytes_checked);
  endtask
endclass
