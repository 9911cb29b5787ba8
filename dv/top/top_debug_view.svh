// top_debug_view: what the debug module's model (dl_debug_model) needs from the cluster, from
// the test bench's own knowledge: the harts (slot h; helpers as the test formed its groups;
// halted and held from the redundancy unit's boundary, top_inject_if), the architectural
// registers of a halted hart from its commit monitor against Spike (a GPR: its last value in
// Spike's trace up to the commits compared so far; dpc: the PC of the next commit Spike
// expects; CSRs the program never writes: their reset values in the core document, CSRs Table),
// overridden by what the debugger wrote, and memory: the scratchpad as the cluster model knows
// it (the debugger's writes enter it), the fabric memory image of the AXI memory agent, and the
// peripheral registers of the registers document that a test reaches (cluster control's ID,
// VERSION, FETCH_EN and BOOT_ADDR). Pages absent from the cluster model and the per-core alias
// page answer with an error (the debug module document, Abstract commands).
class top_debug_view extends dl_debug_view;
  top_cfg                      cfg;
  top_env                      env;
  virtual top_inject_if        inj;
  bit                          is_helper                            [dl_pkg::MaxCores];
  // values the debugger wrote while the hart is halted (cleared when the test restores them)
  logic                 [31:0] gpr_over[int unsigned][int unsigned];
  logic                 [31:0] csr_over[int unsigned][int unsigned];
  // per hart: what dcsr is expected to hold (cause and step are set by the test)
  logic                 [31:0] dcsr_expect                          [dl_pkg::MaxCores];
  bit                          dcsr_known                           [dl_pkg::MaxCores];
  logic                 [31:0] boot_addr                            [dl_pkg::MaxCores];
  logic                 [31:0] fetch_en;
  // triggers as the debugger set them, per hart and trigger (tselect)
  logic                 [31:0] tselect                              [dl_pkg::MaxCores];
  logic                 [31:0] tdata1                               [dl_pkg::MaxCores]          [2];
  logic                 [31:0] tdata2                               [dl_pkg::MaxCores]          [2];
  // fabric bytes the debugger wrote
  byte unsigned                fab_written[logic                                        [31:0]];

  localparam logic [11:0] CsrMstatus = 12'h300;
  localparam logic [11:0] CsrMisa = 12'h301;
  localparam logic [11:0] CsrMie = 12'h304;
  localparam logic [11:0] CsrMscratch = 12'h340;
  localparam logic [11:0] CsrMhartid = 12'hF14;
  localparam logic [11:0] CsrTselect = 12'h7A0;
  localparam logic [11:0] CsrTdata1 = 12'h7A1;
  localparam logic [11:0] CsrTdata2 = 12'h7A2;
  localparam logic [11:0] CsrTinfo = 12'h7A4;
  localparam logic [11:0] CsrDcsr = 12'h7B0;
  localparam logic [11:0] CsrDpc = 12'h7B1;
  localparam logic [31:0] MisaValue = 32'h4010_1105;
  // mcontrol (type 2) with the fields the core implements: dmode, action, m, u, execute,
  // store, load; mstatus: MIE, MPIE, MPP, MPRV; dcsr: ebreakm, ebreaku, stepie, step, prv
  localparam logic [31:0] TdataType2 = 32'h2000_0000;
  localparam logic [31:0] Tdata1Writable = 32'h0800_F04F;
  localparam logic [31:0] MstatusWritable = 32'h0002_1888;
  localparam logic [31:0] DcsrWritable = 32'h0000_9807;

  function new(top_cfg cfg, top_env env, virtual top_inject_if inj);
    this.cfg = cfg;
    this.env = env;
    this.inj = inj;
    for (int unsigned h = 0; h < dl_pkg::MaxCores; h++) begin
      is_helper[h]   = 1'b0;
      dcsr_known[h]  = 1'b0;
      dcsr_expect[h] = '0;
      boot_addr[h]   = cfg.fab_base(h);
      tselect[h]     = '0;
      for (int t = 0; t < 2; t++) begin
        tdata1[h][t] = TdataType2;
        tdata2[h][t] = '0;
      end
    end
    fetch_en = 32'((64'(1) << cfg.num_cores) - 1);
  endfunction

  virtual function int unsigned num_harts();
    return cfg.num_cores;
  endfunction

  virtual function bit helper(int unsigned h);
    return (h < dl_pkg::MaxCores) && is_helper[h];
  endfunction

  virtual function bit halted(int unsigned h);
    return (h < cfg.num_cores) && (inj.slot_out[h].debug_halted === 1'b1);
  endfunction

  virtual function bit held(int unsigned h);
    return (h < cfg.num_cores) && (inj.core_hold[h] === 1'b1);
  endfunction

  // GPR i of hart h as Spike has it after the commits compared so far (crt0 zeroes them all).
  function logic [31:0] spike_gpr(int unsigned h, int unsigned i);
    dl_core_scoreboard sb;
    if (i == 0) return '0;
    sb = env.mon[h].sb;
    for (int k = int'(sb.index) - 1; k >= 0; k--) begin
      if (!sb.expected[k].trap && sb.expected[k].rd_we && (sb.expected[k].rd == 5'(i))) begin
        return sb.expected[k].rd_wdata;
      end
    end
    return '0;
  endfunction

  // The PC of the next commit Spike expects of hart h: where a halted hart stands.
  function logic [31:0] next_pc(int unsigned h);
    dl_core_scoreboard sb;
    sb = env.mon[h].sb;
    if (sb.index >= sb.expected.size()) return '0;
    return sb.expected[sb.index].pc;
  endfunction

  // CSRs that the core document lists as not implemented (an access raises an exception).
  static function bit csr_absent(logic [15:0] regno);
    return (regno == 16'h7A5) || (regno == 16'h001) || (regno == 16'h180)
        || (regno == 16'hC01) || (regno == 16'h7B4);
  endfunction

  static function bit csr_read_only(logic [15:0] regno);
    return (regno[11:10] == 2'b11);
  endfunction

  virtual function void reg_read(int unsigned h, logic [15:0] regno, output logic [31:0] value,
                                 output bit known, output bit err);
    value = '0;
    known = 1'b1;
    err   = 1'b0;
    if (regno >= 16'h1000) begin
      int unsigned i;
      i = int'(regno - 16'h1000);
      if (gpr_over.exists(h) && gpr_over[h].exists(i)) value = gpr_over[h][i];
      else value = spike_gpr(h, i);
      return;
    end
    if (csr_absent(regno)) begin
      err = 1'b1;
      return;
    end
    if (csr_over.exists(h) && csr_over[h].exists(int'(regno))) begin
      value = csr_over[h][int'(regno)];
      return;
    end
    case (regno[11:0])
      CsrDpc: value = next_pc(h);
      CsrDcsr: begin
        value = dcsr_expect[h];
        known = dcsr_known[h];
      end
      CsrMstatus, CsrMie, CsrMscratch: value = '0;
      CsrMisa: value = MisaValue;
      CsrMhartid: value = 32'(h);
      CsrTselect: value = tselect[h];
      CsrTdata1: value = tdata1[h][tselect[h][0]];
      CsrTdata2: value = tdata2[h][tselect[h][0]];
      CsrTinfo: value = 32'h4;
      default: known = 1'b0;
    endcase
  endfunction

  virtual function void reg_write(int unsigned h, logic [15:0] regno, logic [31:0] value,
                                  output bit err);
    err = 1'b0;
    if (regno >= 16'h1000) begin
      int unsigned i;
      i = int'(regno - 16'h1000);
      gpr_over[h][i] = (i == 0) ? '0 : value;
      return;
    end
    if (csr_absent(regno) || csr_read_only(regno)) begin
      err = 1'b1;
      return;
    end
    case (regno[11:0])
      CsrTselect: tselect[h] = (value < 2) ? value : tselect[h];
      CsrTdata1: tdata1[h][tselect[h][0]] = TdataType2 | (value & Tdata1Writable);
      CsrTdata2: tdata2[h][tselect[h][0]] = value;
      CsrDcsr: begin
        logic [31:0] v;
        v = (dcsr_expect[h] & ~DcsrWritable) | (value & DcsrWritable);
        // prv: M or U (01 and 10 become U)
        if (v[1:0] != 2'b11) v[1:0] = 2'b00;
        dcsr_expect[h] = v;
      end
      CsrMstatus: begin
        logic [31:0] v;
        v = value & MstatusWritable;
        if (v[12:11] != 2'b11) v[12:11] = 2'b00;
        csr_over[h][int'(regno)] = v;
      end
      default: csr_over[h][int'(regno)] = value;
    endcase
  endfunction

  // The debugger restored what it changed: the hart is back to Spike's state.
  function void restored(int unsigned h);
    if (gpr_over.exists(h)) gpr_over.delete(h);
    if (csr_over.exists(h)) csr_over.delete(h);
  endfunction

  function bit in_spm(logic [31:0] addr);
    return (addr >= dl_pkg::SpmBase) && (addr < dl_pkg::SpmBase + 32'(cfg.spm_bytes));
  endfunction

  function bit in_periph(logic [31:0] addr);
    return (addr >= dl_pkg::PeriphBase) && (addr < 32'h1030_0000);
  endfunction

  // Peripheral words the tests reach (registers document, cluster control); err for a page
  // the cluster does not have and for the alias page.
  function void periph_word(logic [31:0] addr, output logic [31:0] value, output bit known,
                            output bit err);
    logic [ 7:0] page;
    logic [11:0] offset;
    page   = addr[19:12];
    offset = {addr[11:2], 2'b00};
    value  = '0;
    known  = 1'b0;
    err    = 1'b0;
    if ((page == dl_pkg::PageCoreAlias) || !dl_cluster_model_page_present(
        env.host_sb.model, int'(page)
      )) begin
      err = 1'b1;
      return;
    end
    if (page != dl_pkg::PageClusterCtrl) return;
    known = 1'b1;
    case (offset)
      12'h000: value = 32'h444C_4343;
      12'h004: value = 32'h0001_0000;
      12'h010: value = fetch_en;
      default: begin
        if ((offset >= 12'h040) && (offset < 12'h040 + 12'(4 * cfg.num_cores))) begin
          value = boot_addr[(offset-12'h040)>>2];
        end else begin
          known = 1'b0;
          // offsets without a register (registers document, cluster control) answer an error
          err   = (offset == 12'h02C) || (offset == 12'h03C) || (offset >= 12'h040);
        end
      end
    endcase
  endfunction

  virtual function void mem_read(logic [31:0] addr, int unsigned bytes, output logic [31:0] value,
                                 output bit known, output bit err);
    value = '0;
    known = 1'b1;
    err   = 1'b0;
    if (in_spm(addr)) begin
      for (int unsigned b = 0; b < bytes; b++) begin
        byte unsigned v;
        if (env.host_sb.spm_known(addr + 32'(b), v)) value[8*b+:8] = v;
        else known = 1'b0;
      end
    end else if (in_periph(addr)) begin
      logic [31:0] word;
      periph_word(addr, word, known, err);
      value = word >> (8 * addr[1:0]);
    end else begin
      for (int unsigned b = 0; b < bytes; b++) begin
        value[8*b+:8] = env.mem.image.read_byte(64'(addr + 32'(b)));
      end
      if (env.mem.drv.region_at(64'(addr), 1'b0) != null) err = 1'b1;
    end
  endfunction

  // bytes = 0: only whether the write fails.
  virtual function void mem_write(logic [31:0] addr, int unsigned bytes, logic [31:0] value,
                                  output bit err);
    err = 1'b0;
    if (in_spm(addr)) begin
      for (int unsigned b = 0; b < bytes; b++) begin
        dl_cluster_model_spm_write(env.host_sb.model, env.host_sb.spm_offset(addr + 32'(b)),
                                   int'(value[8*b+:8]));
      end
    end else if (in_periph(addr)) begin
      logic [31:0] word;
      bit          known;
      periph_word(addr, word, known, err);
      if (err || (bytes == 0)) return;
      // registers take byte enables; BOOT_ADDR is the one the tests write
      if ((addr[19:12] == dl_pkg::PageClusterCtrl) && (addr[11:0] >= 12'h040)
          && (addr[11:0] < 12'h040 + 12'(4 * cfg.num_cores))) begin
        int unsigned i;
        i = int'((addr[11:0] - 12'h040) >> 2);
        for (int unsigned b = 0; b < bytes; b++) begin
          boot_addr[i][8*(addr[1:0]+b)+:8] = value[8*b+:8];
        end
      end
    end else begin
      if (env.mem.drv.region_at(64'(addr), 1'b1) != null) err = 1'b1;
      else for (int unsigned b = 0; b < bytes; b++) fab_written[addr+32'(b)] = value[8*b+:8];
    end
  endfunction
endclass
