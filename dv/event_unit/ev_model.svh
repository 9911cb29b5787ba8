// ev_model: reference model of the event page's registers, written from the event unit document
// (Registers; Register access pipeline: byte enables, err for an offset without a register, RO
// writes ignored, WO reads 0, writes answer 0; Event buffers and masks; Host event buffer) for
// non-blocking accesses: it predicts the answer of each access and keeps the buffers, masks,
// MSIP and MTIMECMP of every logical core and the host, and the barrier masks. mtime runs on
// its own: its reads are not predicted. Event-line pulses enter through pulse().
class ev_model #(
  int unsigned NumCores    = 3,
  int unsigned NumBarriers = 2
);
  logic [31:0] host_mask;
  logic [31:0] host_buf;
  logic [31:0] ev_mask   [   NumCores];
  logic [31:0] ev_buf    [   NumCores];
  logic        msip      [   NumCores];
  logic [63:0] mtimecmp  [   NumCores];
  logic [31:0] bar_mask  [NumBarriers];

  function new();
    reset();
  endfunction

  function void reset();
    host_mask = '0;
    host_buf  = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      ev_mask[c]  = '0;
      ev_buf[c]   = '0;
      msip[c]     = 1'b0;
      mtimecmp[c] = '1;
    end
    foreach (bar_mask[b]) bar_mask[b] = '0;
  endfunction

  // event lines (one pulse each) into every logical core's buffer and the host's
  function void pulse(logic [31:0] lines, logic [NumCores-1:0] cores, bit host);
    for (int unsigned c = 0; c < NumCores; c++) if (cores[c]) ev_buf[c] |= lines;
    if (host) host_buf |= lines;
  endfunction

  static function logic [31:0] byte_mask(logic [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [3:0] be);
    return (old & ~byte_mask(be)) | (wdata & byte_mask(be));
  endfunction

  // One access: the answer (rdata, err) and whether rdata is predicted.
  function void access (int unsigned src, bit alias_page, logic [11:0] offset, bit we,
                        logic [3:0] be, logic [31:0] wdata, output logic [31:0] rdata,
                        output bit err, output bit known);
    logic [31:0] bm;
    bm    = byte_mask(be);
    rdata = '0;
    err   = 1'b0;
    known = 1'b1;
    if (alias_page) begin
      // the requesting core's own block at 0x000 .. 0x018, the barriers as on the page
      if (offset < 12'h020) begin
        if (offset > 12'h018) err = 1'b1;
        else core_reg(src, offset[4:0], we, be, wdata, rdata, err);
      end else if ((offset >= 12'h100) && (offset < 12'h180)) begin
        bar_reg(offset, we, be, wdata, rdata, err);
      end else begin
        err = 1'b1;
      end
      if (we) rdata = '0;
      return;
    end
    if (offset < 12'h100) begin
      case (offset)
        12'h000: if (!we) rdata = {16'h0, 8'h20, 4'(NumBarriers), 4'(NumCores)};
        12'h004: begin
          if (we) begin
            pulse({24'h0, wdata[7:0] & bm[7:0]}, NumCores'(wdata[23:16] & bm[23:16]),
                  wdata[24] && be[3]);
          end
        end
        12'h010, 12'h014: known = we;
        12'h020: begin
          if (we) host_mask = merge(host_mask, wdata, be);
          else rdata = host_mask;
        end
        12'h024: if (!we) rdata = host_buf;
        12'h028: if (we) host_buf &= ~(wdata & bm);
        default: err = 1'b1;
      endcase
    end else if (offset < 12'h200) begin
      bar_reg(offset, we, be, wdata, rdata, err);
    end else if (offset < 12'h200 + 12'(NumCores * 32)) begin
      core_reg((offset - 12'h200) >> 5, offset[4:0], we, be, wdata, rdata, err);
    end else begin
      err = 1'b1;
    end
    if (we) rdata = '0;
  endfunction

  function void bar_reg(logic [11:0] offset, bit we, logic [3:0] be, logic [31:0] wdata,
                        output logic [31:0] rdata, output bit err);
    int unsigned b;
    b     = (offset - 12'h100) >> 4;
    rdata = '0;
    err   = 1'b0;
    if ((offset >= 12'h180) || (b >= NumBarriers) || (offset[3:0] > 4'h8)) begin
      err = 1'b1;
      return;
    end
    case (offset[3:0])
      4'h0: begin
        if (we) bar_mask[b] = merge(bar_mask[b], wdata, be) & ((32'd1 << NumCores) - 1);
        else rdata = bar_mask[b];
      end
      4'h4: rdata = '0;  // nobody waits: the test's reads never block
      default: err = 1'b1;  // BAR_WAIT is not read by this test; others have no register
    endcase
  endfunction

  function void core_reg(int unsigned c, logic [4:0] off, bit we, logic [3:0] be,
                         logic [31:0] wdata, output logic [31:0] rdata, output bit err);
    logic [31:0] bm;
    logic [31:0] v;
    bm    = byte_mask(be);
    rdata = '0;
    err   = 1'b0;
    case (off)
      5'h00: begin
        if (we) ev_mask[c] = merge(ev_mask[c], wdata, be);
        else rdata = ev_mask[c];
      end
      5'h04:   if (!we) rdata = ev_buf[c];
      5'h08:   if (we) ev_buf[c] &= ~(wdata & bm);
      5'h0c: begin
        if (!we) begin
          // non-blocking wait: the unmasked events, consumed, or the retry value
          v = ev_buf[c] & ev_mask[c];
          rdata = (v != 0) ? v : dl_pkg::RegRetryValue;
          ev_buf[c] &= ~v;
        end
      end
      5'h10: begin
        if (we) begin
          if (be[0]) msip[c] = wdata[0];
        end else begin
          rdata = {31'b0, msip[c]};
        end
      end
      5'h14: begin
        if (we) mtimecmp[c][31:0] = merge(mtimecmp[c][31:0], wdata, be);
        else rdata = mtimecmp[c][31:0];
      end
      5'h18: begin
        if (we) mtimecmp[c][63:32] = merge(mtimecmp[c][63:32], wdata, be);
        else rdata = mtimecmp[c][63:32];
      end
      default: err = 1'b1;
    endcase
  endfunction
endclass
