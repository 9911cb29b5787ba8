// dl_hmr_triple: one triple of the redundancy unit: majority vote, output gating, held state.
// The triple's output is the bitwise majority of its three members' bundles (dl_hmr_voter); a
// member that differs from the vote is flagged and accumulates in the OUTVOTED mask. With two
// differing members (two flagged in one cycle, or a new flag while another member is outvoted)
// no fetch valid, kill, flush or debug handshake leaves and a presented data request is
// cancelled in that cycle (late: the flags come from the voters), and the triple is held from
// the next cycle until release_i or until it is no longer active; while held, or while a
// recovery or lock sequence holds it (seq_hold_i, a flop), the data request valid is gated too.
// During a sequence (seq_busy_i) no flag is new and nothing sets the held state: the members
// differ until they are restored. held_o is a flop of its own (loaded with the next cycle's mode,
// en_next_i), so the hold of the cores starts at a flop. With check_i low (an exit is applied)
// no member is flagged: no gating, no OUTVOTED, no held state.
// Latency: combinational from the members to out_o and req_valid_o (majority gates only);
// outvoted_o and held_o are registered.
module dl_hmr_triple #(
  parameter type core_out_t = dl_hmr_pkg::core_out_t
) (
  // clock and reset
  input  logic            clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic            rst_ni,
  // verilator lint_on SYNCASYNCNET
  // members' bundles, member m = core k + m * N/3
  input  core_out_t [2:0] member_i,
  // group state
  input  logic            en_i,              // triple active
  input  logic            en_next_i,         // triple active in the next cycle
  input  logic            seq_busy_i,        // recovery or lock sequence running
  input  logic            seq_hold_i,        // members held by a sequence (flop)
  input  logic            release_i,         // the sequence ended: leave the held state
  input  logic            outvoted_clear_i,  // accepted request or release: clear OUTVOTED
  input  logic            check_i,           // the vote's flags count in this cycle (early)
  // outputs
  output core_out_t       out_o,             // to the main slot (when active)
  output logic            req_valid_o,       // voted data request valid, ungated
  output logic      [2:0] flags_o,           // member m differs from the vote (late)
  output logic      [2:0] outvoted_o,        // flagged since the last clear
  output logic      [2:0] outvoted_new_o,    // flagged now and not before (not in sequences)
  output logic            double_o,          // two members differ: no trusted majority (late)
  output logic            held_o,            // held and still active
  output logic            held_next_o        // held in the next cycle
);

  localparam int unsigned OutBits = $bits(core_out_t);

  typedef logic [OutBits-1:0] out_vec_t;

  out_vec_t       voted;
  logic     [2:0] differ;
  logic     [2:0] flags;
  logic     [2:0] outvoted_q;
  logic     [2:0] outvoted_new;
  logic           multi;
  logic           double;
  logic           held_q;
  logic           held_d;
  logic           held;

  dl_hmr_voter #(
    .Width(OutBits)
  ) u_voter (
    .in0_i     (out_vec_t'(member_i[0])),
    .in1_i     (out_vec_t'(member_i[1])),
    .in2_i     (out_vec_t'(member_i[2])),
    .voted_o   (voted),
    .mismatch_o(differ)
  );

  assign flags        = differ & {3{check_i}};

  assign outvoted_new = (en_i && !seq_busy_i) ? (flags & ~outvoted_q) : 3'b000;
  assign multi        = (flags[0] && flags[1]) || (flags[0] && flags[2]) || (flags[1] && flags[2]);
  // Two members differing in one cycle, or a second member differing after the first was
  // outvoted: the majority may be wrong, so the triple is treated like a mismatching pair.
  assign double       = en_i && (multi || ((|outvoted_new) && (|outvoted_q)));
  assign held         = held_q;

  core_out_t voted_out;
  logic      block_all;  // late: two members differ, held, or held by a sequence
  logic      block_req;  // from flops: held, or held by a sequence

  assign voted_out = core_out_t'(voted);
  assign block_req = held || seq_hold_i;
  assign block_all = double || block_req;

  // The voted data request valid leaves ungated by the double flag, like a pair's by its full
  // check: the flag is late, and the forced cancel in the grant cycle keeps the access free of
  // side effects.
  assign out_o = dl_hmr_pkg::hmr_gate_outputs(voted_out, block_all, block_req);

  // Held from the cycle after two members differ until released or no longer active; the flop
  // holds the held state of the next cycle including that cycle's mode (double includes en_i).
  assign held_d = en_next_i && ((held_q && !release_i) || (double && !seq_busy_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_held
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= held_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_outvoted
    if (!rst_ni) begin
      outvoted_q <= 3'b000;
    end else if (outvoted_clear_i) begin
      outvoted_q <= 3'b000;
    end else begin
      outvoted_q <= outvoted_q | outvoted_new;
    end
  end

  assign req_valid_o    = voted_out.data_req_valid;
  assign flags_o        = flags;
  assign outvoted_o     = outvoted_q;
  assign outvoted_new_o = outvoted_new;
  assign double_o       = double;
  assign held_next_o    = held_d;
  assign held_o         = held;

`ifndef SYNTHESIS
  // The held state is that of an active triple only.
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> en_i)
  else $error("dl_hmr_triple: held while not active");
  // With two differing members or held, nothing but a cancelled data request leaves.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_all |-> !out_o.fetch_req_valid && !out_o.fetch_kill && !out_o.icache_flush
               && !out_o.dbg_reg_req_ready && !out_o.dbg_reg_rsp_valid
               && (!out_o.data_req_valid || out_o.data_cancel))
  else $error("dl_hmr_triple: emitted with two differing members or held");
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_req |-> !out_o.data_req_valid)
  else $error("dl_hmr_triple: data request while held");
`endif

endmodule
