// dl_event_timer: machine timer and software interrupts of the event unit.
// mtime: 64-bit counter, +1 every cycle except a cycle in which a half is written (the written
// half takes the merged write data, the other half keeps its value). The high half carries from
// a registered flag (low half all ones), so each half is a 32-bit incrementer. mtimecmp (reset
// all ones) and msip per logical core. timer_irq_o[c] = (mtime >= mtimecmp[c]), registered.
// Writes: one-cycle write enables with data and a byte mask, taking effect at the clock edge.
// Latency: a write in cycle e is visible in e + 1; timer_irq_o follows mtime and mtimecmp by one
// cycle; msip_o is the register itself. No handshake.
module dl_event_timer #(
  parameter  dl_pkg::dl_cfg_t Cfg      = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     NumCores = Cfg.NumCores
) (
  // clock and reset
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // writes from the event page's execute cycle: [0] low half, [1] high half
  input  logic [         1:0]       mtime_we_i,
  input  logic [NumCores-1:0][ 1:0] mtimecmp_we_i,
  input  logic [NumCores-1:0]       msip_we_i,
  input  logic [        31:0]       wdata_i,
  input  logic [        31:0]       wmask_i,
  // state for reads
  output logic [        63:0]       mtime_o,
  output logic [NumCores-1:0][63:0] mtimecmp_o,
  // interrupts, registered
  output logic [NumCores-1:0]       msip_o,
  output logic [NumCores-1:0]       timer_irq_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_event_timer: invalid configuration");
  end

  localparam logic [31:0] AllOnes = '1;
  localparam logic [31:0] AllOnesButOne = 32'hFFFF_FFFE;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] wdata,
                                        logic [31:0] wmask);
    return (old_value & ~wmask) | (wdata & wmask);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // mtime
  // ---------------------------------------------------------------------------------------------

  logic [31:0] mtime_lo_q;
  logic [31:0] mtime_hi_q;
  logic        carry_q;  // mtime_lo_q is all ones: the next increment carries into the high half
  logic [31:0] mtime_lo_d;
  logic [31:0] mtime_hi_d;
  logic        carry_d;
  logic [31:0] lo_written;

  assign lo_written = merge(mtime_lo_q, wdata_i, wmask_i);

  always_comb begin : proc_mtime_next
    if (mtime_we_i[0]) begin
      mtime_lo_d = lo_written;
      mtime_hi_d = mtime_hi_q;
      carry_d    = (lo_written == AllOnes);
    end else if (mtime_we_i[1]) begin
      mtime_lo_d = mtime_lo_q;
      mtime_hi_d = merge(mtime_hi_q, wdata_i, wmask_i);
      carry_d    = carry_q;
    end else begin
      mtime_lo_d = mtime_lo_q + 32'd1;
      mtime_hi_d = mtime_hi_q + 32'(carry_q);
      carry_d    = (mtime_lo_q == AllOnesButOne);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mtime
    if (!rst_ni) begin
      mtime_lo_q <= '0;
      mtime_hi_q <= '0;
      carry_q    <= 1'b0;
    end else begin
      mtime_lo_q <= mtime_lo_d;
      mtime_hi_q <= mtime_hi_d;
      carry_q    <= carry_d;
    end
  end

  assign mtime_o = {mtime_hi_q, mtime_lo_q};

  // ---------------------------------------------------------------------------------------------
  // mtimecmp, msip and the interrupts
  // ---------------------------------------------------------------------------------------------

  logic [NumCores-1:0][63:0] mtimecmp_q;
  logic [NumCores-1:0]       msip_q;
  logic [NumCores-1:0]       timer_irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mtimecmp
    if (!rst_ni) begin
      mtimecmp_q <= '1;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (mtimecmp_we_i[c][0]) begin
          mtimecmp_q[c][31:0] <= merge(mtimecmp_q[c][31:0], wdata_i, wmask_i);
        end
        if (mtimecmp_we_i[c][1]) begin
          mtimecmp_q[c][63:32] <= merge(mtimecmp_q[c][63:32], wdata_i, wmask_i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_msip
    if (!rst_ni) begin
      msip_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (msip_we_i[c] && wmask_i[0]) begin
          msip_q[c] <= wdata_i[0];
        end
      end
    end
  end

  // The 64-bit compare is alone in its cycle: flops to flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_timer_irq
    if (!rst_ni) begin
      timer_irq_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        timer_irq_q[c] <= ({mtime_hi_q, mtime_lo_q} >= mtimecmp_q[c]);
      end
    end
  end

  assign mtimecmp_o  = mtimecmp_q;
  assign msip_o      = msip_q;
  assign timer_irq_o = timer_irq_q;

`ifndef SYNTHESIS
  // At most one half of mtime is written per cycle (one register access per cycle).
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mtime_we_i))
  else $error("dl_event_timer: both halves of mtime written in one cycle");
  // The carry flag mirrors the low half.
  assert property (@(posedge clk_i) disable iff (!rst_ni) carry_q == (mtime_lo_q == AllOnes))
  else $error("dl_event_timer: carry flag out of step with mtime");
`endif

endmodule
