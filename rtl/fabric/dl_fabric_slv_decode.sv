// dl_fabric_slv_decode: burst decode of the AXI slave port, combinational. From a burst's
// address, type, size, length and direction it finds the kind: scratchpad, register (a page
// with a target), push (a write of the work-queue push page, when WqPushPresent), DECERR (a
// hole of the 16 MiB window, a page without a target, the per-core alias page) or SLVERR
// (FIXED, WRAP or reserved burst type, a beat wider than the 64-bit bus, a burst that crosses
// a 4 KiB boundary, a read of the push page). Holes take precedence over burst-type errors.
// Address bits above the window are not decoded: the system interconnect has selected the
// window. No latency, no handshake.
module dl_fabric_slv_decode #(
  parameter dl_pkg::dl_cfg_t        Cfg           = dl_pkg::DlCfgFlowOffload,
  parameter logic            [15:0] PagePresent   = 16'h01FF,
  parameter bit                     WqPushPresent = 1'b0
) (
  input  logic                         [Cfg.AxiAddrBits-1:0] addr_i,
  input  logic                         [                1:0] burst_i,
  input  logic                         [                2:0] size_i,
  input  logic                         [                7:0] len_i,
  input  logic                                               write_i,
  output dl_fabric_slv_pkg::slv_kind_e                       kind_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_fabric_slv_decode: invalid configuration");
  end

  localparam int unsigned WinBits = dl_pkg::SlvWindowBits;
  localparam int unsigned SpmBytes = dl_pkg::dl_spm_bytes(Cfg);
  localparam int unsigned PeriphBytes = 32'h0010_0000;  // 0x1020_0000 .. 0x102F_FFFF
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] MaxSize = 3'd3;  // 8 bytes, the bus width
  localparam logic [WinBits:0] PeriphEnd = {1'b0, dl_pkg::SlvPeriphOffset}
                                         + (WinBits + 1)'(PeriphBytes);

  logic [WinBits-1:0] offset;
  logic               in_spm;
  logic               in_periph;
  logic [        7:0] page;
  logic               page_ok;
  logic               push_page;

  assign offset    = addr_i[WinBits-1:0];
  assign in_spm    = ({1'b0, offset} < (WinBits + 1)'(SpmBytes));
  assign in_periph = (offset >= dl_pkg::SlvPeriphOffset) && ({1'b0, offset} < PeriphEnd);
  assign page      = offset[dl_pkg::PageBits+:8];
  assign page_ok   = (page < 8'd16) && (page != dl_pkg::PageCoreAlias) && PagePresent[page[3:0]];
  assign push_page = WqPushPresent && in_periph && (page == dl_pkg::PageWqPush);

  // 4 KiB rule: the first beat's address aligned down to the beat size, plus the burst's bytes,
  // must not pass the end of the page. Only sizes up to the bus width reach this test.
  logic [ 2:0] size_low;  // 2**size - 1
  logic [11:0] first_aligned;
  logic [12:0] burst_bytes;
  logic [12:0] burst_end;  // one past the last byte, relative to the page
  logic        crosses_page;

  always_comb begin : proc_size_low
    case (size_i[1:0])
      2'd0:    size_low = 3'd0;
      2'd1:    size_low = 3'd1;
      2'd2:    size_low = 3'd3;
      default: size_low = 3'd7;
    endcase
  end

  assign first_aligned = addr_i[11:0] & ~{9'd0, size_low};
  assign burst_bytes   = ({5'd0, len_i} + 13'd1) << size_i[1:0];
  assign burst_end     = {1'b0, first_aligned} + burst_bytes;
  assign crosses_page  = (burst_end > 13'h1000);

  always_comb begin : proc_kind
    if (!(in_spm || (in_periph && (page_ok || push_page)))) begin
      kind_o = dl_fabric_slv_pkg::KindDecErr;
    end else if ((burst_i != BurstIncr) || (size_i > MaxSize) || crosses_page
                 || (push_page && !write_i)) begin
      kind_o = dl_fabric_slv_pkg::KindSlvErr;
    end else if (in_spm) begin
      kind_o = dl_fabric_slv_pkg::KindSpm;
    end else if (push_page) begin
      kind_o = dl_fabric_slv_pkg::KindPush;
    end else begin
      kind_o = dl_fabric_slv_pkg::KindReg;
    end
  end

  // The window is selected outside the cluster.
  logic unused_upper_addr;
  assign unused_upper_addr = ^addr_i[Cfg.AxiAddrBits-1:WinBits];

`ifndef SYNTHESIS
  // The scratchpad and the peripheral range never overlap (scratchpad at most 2 MiB).
  always_comb begin : proc_assert
    assert final (!(in_spm && in_periph))
    else $error("dl_fabric_slv_decode: scratchpad and peripheral ranges overlap");
  end
`endif

endmodule
