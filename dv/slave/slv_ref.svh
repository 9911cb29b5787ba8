// slv_ref: the slave port's behaviour as the fabric slave port document states it, for the
// scoreboard: burst decode (holes and pages without a target DECERR, taking precedence over
// FIXED/WRAP/reserved bursts, AxSIZE above 3, bursts that cross a 4 KiB boundary and reads of
// the work-queue push page, which are SLVERR; writes of the push page are push bursts), beat
// byte masks and lane words, and the register model's fixed answers (which offsets answer err,
// initial contents).
class slv_ref;
  typedef enum int unsigned {
    KindSpm,
    KindReg,
    KindDecErr,
    KindSlvErr,
    KindPush
  } kind_e;

  dl_pkg::dl_cfg_t cfg;
  logic [15:0]     page_present;
  bit              push_present;   // the push page PageWqPush exists

  function new(dl_pkg::dl_cfg_t cfg, logic [15:0] page_present, bit push_present);
    this.cfg          = cfg;
    this.page_present = page_present;
    this.push_present = push_present;
  endfunction

  function bit is_push_page(int unsigned off);
    return push_present && (off >= 32'h20_0000) && (off < 32'h30_0000)
        && (((off >> 12) & 8'hFF) == dl_pkg::PageWqPush);
  endfunction

  // Window offset of an AXI address (bits 39:24 are not decoded).
  static function int unsigned window_off(logic [63:0] addr);
    return int'(addr[23:0]);
  endfunction

  function kind_e kind(dl_axi_master_pkg::dl_axi_master_txn t);
    int unsigned off;
    int unsigned page;
    off = window_off(t.addr);
    if (off < dl_pkg::dl_spm_bytes(cfg)) begin
      // scratchpad
    end else if ((off >= 32'h20_0000) && (off < 32'h30_0000)) begin
      page = (off >> 12) & 8'hFF;
      if (!is_push_page(off) && ((page >= 16) || !page_present[page] || (page == 8'h0F))) begin
        return KindDecErr;
      end
    end else begin
      return KindDecErr;
    end
    if ((t.burst != 2'b01) || (t.size > 3) || crosses_4k(t) || (is_push_page(off) && !t.is_write))
    begin
      return KindSlvErr;
    end
    if (is_push_page(off)) return KindPush;
    return (off < dl_pkg::dl_spm_bytes(cfg)) ? KindSpm : KindReg;
  endfunction

  // 4 KiB rule: the first address aligned down to the beat size plus the burst's bytes passes
  // the end of the first address's 4 KiB page.
  static function bit crosses_4k(dl_axi_master_pkg::dl_axi_master_txn t);
    int unsigned first;
    first = int'(t.addr[11:0]) & ~((1 << t.size) - 1);
    return first + ((int'(t.len) + 1) << t.size) > 4096;
  endfunction

  static function string kind_name(kind_e k);
    case (k)
      KindSpm:    return "scratchpad";
      KindReg:    return "register";
      KindDecErr: return "DECERR";
      KindPush:   return "push";
      default:    return "SLVERR";
    endcase
  endfunction

  // Byte mask of beat i on the 64-bit bus (bit j: byte j), for writes ANDed with WSTRB unless
  // lanes_only.
  static function logic [7:0] beat_mask(dl_axi_master_pkg::dl_axi_master_txn t, int unsigned i,
                                        bit lanes_only = 1'b0);
    logic [63:0] a;
    logic [7:0]  m;
    int unsigned lo;
    int unsigned hi;
    a  = t.beat_addr(i);
    lo = int'(a[2:0]);
    hi = lo | ((1 << t.size) - 1);
    m  = '0;
    for (int unsigned j = lo; j <= hi && j < 8; j++) begin
      m[j] = 1'b1;
    end
    if (t.is_write && !lanes_only) begin
      m &= t.wstrb[i][7:0];
    end
    return m;
  endfunction

  // The register model's answer: offsets 0xF00 .. 0xFFF of every page answer err.
  static function bit reg_err(logic [11:0] offset);
    return offset[11:8] == 4'hF;
  endfunction

  // Contents of a never-written byte of the lane model or the register model.
  static function logic [7:0] init_byte(int unsigned off);
    int unsigned h;
    h = (off * 32'h9E37_79B1) ^ (off >> 7);
    return h[31:24] ^ h[7:0];
  endfunction

  static function logic [31:0] init_word(int unsigned off);
    return {init_byte(off + 3), init_byte(off + 2), init_byte(off + 1), init_byte(off)};
  endfunction
endclass
