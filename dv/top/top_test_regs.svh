// top_test_regs: the host walks every register of every page that has a target, through the
// slave port, while the cores are idle (before the first fetch enable): the reset value, then
// per access type: RW all ones, all zeros, a random pattern, a byte and a halfword write and
// the reset value again, each read back (also by byte and halfword reads); RO written
// (ignored or err, as the page's document says) and read back; WO written and reading 0; RW1C
// written with ones. Then offsets without a register, pages without a target, the alias page
// and the holes of the window; 64-bit beats and bursts across registers; the host interrupt
// (IRQ_SET, IRQ_ENABLE, RW1C clear, irq_host_o, the redundancy unit's interrupt as source 0);
// the grouping rules (accepted and rejected mode writes, GROUP_STATUS, the fault log with
// FaultModeReject entries, overflow, pop); the scratchpad counters against the host's own
// lane accesses. Every response and read value is predicted by the cluster model and compared
// by the scoreboard. Then a reset (reset values read again), the cores run their programs,
// the end checks, and a read-only pass over every register (counters as bounds).
class top_test_regs extends top_test_base;
  chandle model;
  int unsigned walked;

  function new(top_cfg cfg);
    super.new(cfg);
    model = env.host_sb.model;
  endfunction

  function logic [63:0] reg_addr(int page, logic [11:0] offset);
    return 64'(dl_pkg::SlvPeriphOffset) + 64'({8'(page), offset});
  endfunction

  task rd(int page, logic [11:0] offset);
    logic [31:0] v;
    logic [ 1:0] resp;
    env.host.read32(reg_addr(page, offset), v, resp);
  endtask

  // A byte or halfword read at a byte offset of a register.
  task rd_narrow(int page, logic [11:0] offset, int unsigned size);
    logic [63:0] v;
    logic [ 1:0] resp;
    bit          aborted;
    env.host.read(reg_addr(page, offset), size, v, resp, aborted);
  endtask

  task wr(int page, logic [11:0] offset, logic [31:0] data);
    logic [1:0] resp;
    env.host.write32(reg_addr(page, offset), data, resp);
  endtask

  // A byte or halfword write at a byte offset of a register.
  task wr_narrow(int page, logic [11:0] offset, int unsigned size, logic [31:0] data);
    logic [1:0] resp;
    bit aborted;
    env.host.write(reg_addr(page, offset), size, 64'(data), resp, aborted);
  endtask

  // Whether a write to this register would start a core or must be left to its own sequence.
  function bit special(int page, logic [11:0] offset);
    if (page == int'(dl_pkg::PageClusterCtrl)) begin
      // FETCH_EN starts cores; IRQ_STATUS, IRQ_ENABLE, IRQ_SET have their own sequence
      return (offset == 12'h010) || (offset == 12'h030) || (offset == 12'h034) ||
             (offset == 12'h038);
    end
    if (page == int'(dl_pkg::PageHmr)) begin
      // mode registers have their own sequence (grouping)
      return (offset >= 12'h010) && (offset < 12'h030);
    end
    return 1'b0;
  endfunction

  task walk_register(int page, int index);
    logic [11:0] offset;
    int          access;
    logic [31:0] reset_value;
    logic [ 1:0] resp;
    offset = 12'(dl_cluster_model_reg_offset(model, page, index));
    access = dl_cluster_model_reg_access(model, page, index);
    env.host.read32(reg_addr(page, offset), reset_value, resp);
    walked++;
    if (special(page, offset)) begin
      if ((page == int'(dl_pkg::PageClusterCtrl)) && (offset == 12'h010)) begin
        wr(page, offset, 32'h0);
        rd(page, offset);
      end
      return;
    end
    case (access)
      1: begin  // RW
        wr(page, offset, 32'hffff_ffff);
        rd(page, offset);
        wr(page, offset, 32'h0);
        rd(page, offset);
        wr(page, offset, $urandom);
        rd(page, offset);
        wr_narrow(page, offset + 12'($urandom_range(3)), 0, $urandom);
        rd(page, offset);
        wr_narrow(page, offset + 12'(2 * $urandom_range(1)), 1, $urandom);
        rd(page, offset);
        rd_narrow(page, offset + 12'($urandom_range(3)), 0);
        rd_narrow(page, offset + 12'(2 * $urandom_range(1)), 1);
        wr(page, offset, reset_value);
        rd(page, offset);
      end
      0, 2, 3: begin  // RO, WO, RW1C
        wr(page, offset, 32'hffff_ffff);
        rd(page, offset);
        wr(page, offset, 32'h0);
        rd(page, offset);
      end
      default: ;  // W1S: in the interrupt sequence
    endcase
  endtask

  // Offsets without a register: the word after each register, the page's last word, and a few
  // at random, each read and written.
  task holes(int page);
    int          n;
    bit          used [int unsigned];
    logic [11:0] probe[$];
    n = dl_cluster_model_num_regs(model, page);
    for (int i = 0; i < n; i++) used[dl_cluster_model_reg_offset(model, page, i)] = 1'b1;
    for (int i = 0; i < n; i++)
      probe.push_back(12'(dl_cluster_model_reg_offset(model, page, i) + 4));
    probe.push_back(12'hffc);
    repeat (6) probe.push_back(12'(4 * $urandom_range(1023)));
    foreach (probe[k]) begin
      if (used.exists(int'(probe[k]))) continue;
      rd(page, probe[k]);
      wr(page, probe[k], 32'h5a5a_5a5a);
      used[int'(probe[k])] = 1'b1;
    end
  endtask

  // Pages without a target, the alias page, pages 16 and above, and the holes of the window.
  task absent();
    logic [31:0] v;
    logic [ 1:0] resp;
    for (int page = 0; page < 16; page++) begin
      if (dl_cluster_model_page_present(model, page)) continue;
      rd(page, 12'h000);
      wr(page, 12'h004, 32'h1);
    end
    env.host.read32(64'h20_0000 + 64'(16 << 12), v, resp);
    env.host.write32(64'h2f_f000, 32'h1, resp);
    env.host.read32(64'(cfg.spm_bytes), v, resp);
    env.host.write32(64'h1f_fffc, 32'h1, resp);
    env.host.read32(64'h30_0000, v, resp);
    env.host.write32(64'hff_fff8, 32'h1, resp);
    // address bits 39:24 are not decoded
    env.host.read32(64'h12_0020_0000, v, resp);
  endtask

  // 64-bit beats and bursts over the first registers of every present page: two register
  // accesses per beat, low word first; a beat with a hole answers SLVERR.
  task bursts();
    logic [63:0] data    [$];
    logic [ 7:0] strb    [$];
    logic [ 1:0] rresp   [$];
    logic [ 1:0] resp;
    bit          aborted;
    for (int page = 0; page < 16; page++) begin
      if (!dl_cluster_model_page_present(model, page)) continue;
      env.host.read_burst(reg_addr(page, 12'h000), 3, 7, data, rresp, aborted);
      env.host.read_burst(reg_addr(page, 12'h004), 2, 3, data, rresp, aborted);
    end
    // a two-beat write to ARB_CTRL .. CORE_CLASS (0x018 .. 0x027), then their reset values
    data.delete();
    strb.delete();
    data.push_back({32'h0000_3008, 32'h0000_0003});
    data.push_back({32'h0000_0aaa, 32'h0203_0405});
    strb.push_back(8'hff);
    strb.push_back(8'hff);
    env.host.write_burst(reg_addr(0, 12'h018), 3, 1, data, strb, resp, aborted);
    env.host.read_burst(reg_addr(0, 12'h018), 3, 1, data, rresp, aborted);
    env.reset_cluster(6);
  endtask

  // The host interrupt: IRQ_ENABLE patterns with no status, IRQ_SET with the interrupt disabled,
  // then enabled (irq_host_o high), RW1C clears by word and by byte.
  task interrupts();
    logic [11:0] st = 12'h030;
    logic [11:0] en = 12'h034;
    logic [11:0] set = 12'h038;
    wr(0, en, 32'hffff_ffff);
    rd(0, en);
    wr(0, en, 32'h0);
    rd(0, st);
    wr(0, set, 32'hffff_ffff);
    rd(0, st);
    rd(0, set);
    wr(0, en, 32'h0000_0001);
    rd(0, en);
    wr(0, st, 32'hffff_fffe);
    rd(0, st);
    wr(0, st, 32'h0000_0001);
    rd(0, st);
    wr(0, set, $urandom);
    rd(0, st);
    wr(0, en, 32'hffff_ffff);
    rd(0, en);
    wr_narrow(0, st + 12'h1, 0, 32'hff);
    rd(0, st);
    wr(0, st, 32'hffff_ffff);
    rd(0, st);
    wr(0, en, 32'h0);
    rd(0, en);
  endtask

  // Mode registers: every pair and triple alone, overlapping requests rejected, GROUP_STATUS,
  // the fault log (entries, head, pop, overflow), the log interrupt; everything split again.
  task grouping();
    int          h;
    int unsigned pairs;
    int unsigned triples;
    h = int'(dl_pkg::PageHmr);
    if (!dl_cluster_model_page_present(model, h)) return;
    pairs   = cfg.num_cores / 2;
    triples = cfg.num_cores / 3;
    for (int unsigned k = 0; k < pairs; k++) begin
      wr(h, 12'h010 + 12'(4 * k), 32'h1);
      rd(h, 12'h010 + 12'(4 * k));
      rd(h, 12'h008);
    end
    // every triple overlaps an active pair: rejected, logged
    for (int unsigned k = 0; k < triples; k++) begin
      wr(h, 12'h020 + 12'(4 * k), 32'hffff_ffff);
      rd(h, 12'h020 + 12'(4 * k));
      rd(h, 12'h040);
      rd(h, 12'h044);
    end
    rd(h, 12'h008);
    // a write without byte 0 is not a mode request
    wr_narrow(h, 12'h011, 0, 32'h0);
    rd(h, 12'h010);
    for (int unsigned k = 0; k < pairs; k++) begin
      wr(h, 12'h010 + 12'(4 * k), 32'h0);
      rd(h, 12'h010 + 12'(4 * k));
    end
    for (int unsigned k = 0; k < triples; k++) begin
      wr(h, 12'h020 + 12'(4 * k), 32'h1);
      rd(h, 12'h020 + 12'(4 * k));
      rd(h, 12'h008);
    end
    for (int unsigned k = 0; k < pairs; k++) begin
      wr(h, 12'h010 + 12'(4 * k), 32'h1);
      rd(h, 12'h010 + 12'(4 * k));
    end
    rd(h, 12'h008);
    // the log interrupt while entries are waiting: source 0 of cluster control's IRQ_STATUS,
    // sticky, set again while the source is high
    wr(h, 12'h058, 32'h2);
    rd(0, 12'h030);
    wr(0, 12'h034, 32'h1);
    rd(h, 12'h040);
    wr(0, 12'h030, 32'h1);
    rd(0, 12'h030);
    wr(h, 12'h058, 32'h0);
    rd(0, 12'h030);
    wr(0, 12'h030, 32'h1);
    rd(0, 12'h030);
    wr(0, 12'h034, 32'h0);
    // fill the log past its depth: overflow
    for (int unsigned i = 0; i < 12; i++) begin
      wr(h, 12'h010, 32'h1);
      rd(h, 12'h040);
    end
    rd(h, 12'h044);
    wr(h, 12'h040, 32'h2);
    rd(h, 12'h040);
    for (int unsigned i = 0; i < 12; i++) begin
      rd(h, 12'h044);
      rd(h, 12'h048);
      wr(h, 12'h04c, 32'h1);
      rd(h, 12'h040);
    end
    wr(h, 12'h040, 32'h2);
    rd(h, 12'h040);
    for (int unsigned k = 0; k < triples; k++) wr(h, 12'h020 + 12'(4 * k), 32'h0);
    for (int unsigned k = 0; k < pairs; k++) wr(h, 12'h010 + 12'(4 * k), 32'h0);
    rd(h, 12'h008);
    for (int unsigned k = 0; k < pairs; k++) rd(h, 12'h010 + 12'(4 * k));
    for (int unsigned k = 0; k < triples; k++) rd(h, 12'h020 + 12'(4 * k));
  endtask

  // The scratchpad counters against the host's own lane accesses (cores idle): a clear, words,
  // 64-bit beats and bytes under two AxQOS classes, FREEZE.
  task counters();
    int          s;
    logic [31:0] v;
    logic [63:0] d;
    logic [ 1:0] resp;
    bit          aborted;
    s = int'(dl_pkg::PageSpm);
    wr(s, 12'h000, 32'h1);
    for (int c = 0; c < int'(cfg.cfg.NumClasses); c++) begin
      rd(s, 12'h010 + 12'(8 * c));
      rd(s, 12'h014 + 12'(8 * c));
    end
    // AxQOS 0 to class 0 (urgent), the rest as reset
    wr(0, 12'h028, 32'h5555_5554);
    for (int i = 0; i < 6; i++) begin
      env.host.write(cfg.slv_spm(cfg.spm_host() + 32'(8 * i)), i % 4, {$urandom, $urandom}, resp,
                     aborted);
      env.host.read(cfg.slv_spm(cfg.spm_host() + 32'(8 * i)), 3, d, resp, aborted);
    end
    for (int c = 0; c < int'(cfg.cfg.NumClasses); c++) rd(s, 12'h010 + 12'(8 * c));
    wr(s, 12'h000, 32'h2);
    env.host.read32(cfg.slv_spm(cfg.spm_host()), v, resp);
    rd(s, 12'h000);
    for (int c = 0; c < int'(cfg.cfg.NumClasses); c++) rd(s, 12'h010 + 12'(8 * c));
    wr(s, 12'h000, 32'h1);
    rd(s, 12'h010);
    wr(0, 12'h028, 32'h5555_5555);
    env.host.read32(cfg.slv_spm(cfg.spm_host()), v, resp);
    for (int c = 0; c < int'(cfg.cfg.NumClasses); c++) begin
      rd(s, 12'h010 + 12'(8 * c));
      rd(s, 12'h014 + 12'(8 * c));
    end
  endtask

  function int unsigned register_count();
    int unsigned n;
    n = 0;
    for (int page = 0; page < 16; page++) begin
      if (dl_cluster_model_page_present(model, page)) n += dl_cluster_model_num_regs(model, page);
    end
    return n;
  endfunction

  task walk_all();
    for (int page = 0; page < 16; page++) begin
      int n;
      if (!dl_cluster_model_page_present(model, page)) continue;
      n = dl_cluster_model_num_regs(model, page);
      env.rpt.check(n > 0, $sformatf("page %0d has no register in the model", page));
      for (int i = 0; i < n; i++) walk_register(page, i);
      holes(page);
    end
  endtask

  task read_all();
    for (int page = 0; page < 16; page++) begin
      if (!dl_cluster_model_page_present(model, page)) continue;
      for (int i = 0; i < dl_cluster_model_num_regs(model, page); i++) begin
        rd(page, 12'(dl_cluster_model_reg_offset(model, page, i)));
      end
    end
  endtask

  virtual task body();
    int unsigned regs_before;
    walked = 0;
    read_all();
    walk_all();
    interrupts();
    grouping();
    counters();
    absent();
    env.rpt.check(!dl_cluster_model_cores_started(model),
                  "a core was enabled during the register walk");
    bursts();
    // after the reset in bursts(): every register at its reset value again
    regs_before = env.host_sb.regs_checked;
    read_all();
    env.rpt.check(env.host_sb.regs_checked > regs_before,
                  "no register value compared after the reset");
    env.boot();
    env.wait_cores();
    repeat (200) @(posedge env.ctrl.clk_core_i);
    read_all();
    env.rpt.check((walked == register_count()) && (walked > 0), $sformatf(
                  "%0d registers walked of %0d", walked, register_count()));
    // the lanes of the event-unit and work-queue pages are compared by the unit monitor
    env.rpt.check(env.host_sb.regs_checked + env.unit_mon.host_compared > 5 * walked, $sformatf(
                  "only %0d register lanes compared (%0d of them by the unit monitor)",
                  env.host_sb.regs_checked + env.unit_mon.host_compared,
                  env.unit_mon.host_compared));
    $display("register walk: %0d registers walked, %0d register lanes compared (%0d by %s)",
             walked, env.host_sb.regs_checked + env.unit_mon.host_compared,
             env.unit_mon.host_compared, "the unit monitor");
  endtask
endclass
