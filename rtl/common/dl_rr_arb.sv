// dl_rr_arb: round-robin arbiter among NumReq requesters. gnt_o (one-hot or zero), gnt_idx_o
// and valid_o follow req_i combinationally; ready_i only moves state (no path to an output).
// The pointer names the highest-priority requester; the grant goes to the first request at or
// after it, circularly. On an accepted grant (valid_o && ready_i) the pointer moves to the
// granted index plus one. With LockGrant, a grant not accepted is repeated in the next cycle
// (the requester must keep requesting; if it drops, normal arbitration resumes at once).
// Search: one first-one detector over {req, req & mask}, where mask is the thermometer of
// positions at or after the pointer; prefix ORs are log-depth networks, no loop over NumReq.
// Latency: combinational grant; pointer and lock update at the clock edge.
module dl_rr_arb #(
  parameter int unsigned NumReq    = 4,
  parameter bit          LockGrant = 1'b0
) (
  // clock and reset
  input  logic                                           clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic                                           rst_ni,
  // verilator lint_on SYNCASYNCNET
  // requests and acceptance of the grant
  input  logic [                             NumReq-1:0] req_i,
  input  logic                                           ready_i,
  // grant
  output logic [                             NumReq-1:0] gnt_o,
  output logic [((NumReq > 1) ? $clog2(NumReq) : 1)-1:0] gnt_idx_o,
  output logic                                           valid_o
);

  if (NumReq < 1) begin : gen_num_check
    $fatal(1, "dl_rr_arb: NumReq must be at least 1");
  end

  localparam int unsigned DblBits = 2 * NumReq;

  typedef logic [NumReq-1:0] req_vec_t;
  typedef logic [DblBits-1:0] dbl_vec_t;

  // Inclusive prefix OR toward higher positions: y[i] = |x[i:0]. Log-depth networks.
  function automatic dbl_vec_t prefix_or_dbl(dbl_vec_t x);
    dbl_vec_t y;
    y = x;
    for (int unsigned shift = 1; shift < DblBits; shift = shift * 2) begin
      y = y | (y << shift);
    end
    return y;
  endfunction

  function automatic req_vec_t prefix_or_req(req_vec_t x);
    req_vec_t y;
    y = x;
    for (int unsigned shift = 1; shift < NumReq; shift = shift * 2) begin
      y = y | (y << shift);
    end
    return y;
  endfunction

  req_vec_t mask_q;  // thermometer: bit i set when i is at or after the pointer
  req_vec_t mask_d;
  req_vec_t gnt_arb;  // this cycle's round-robin choice
  dbl_vec_t search;
  dbl_vec_t search_thermo;
  dbl_vec_t search_first;

  // Masked requests in the lower half win; otherwise the first request from position 0.
  assign search        = {req_i, req_i & mask_q};
  assign search_thermo = prefix_or_dbl(search);
  assign search_first  = search_thermo & ~(search_thermo << 1);
  assign gnt_arb       = search_first[NumReq-1:0] | search_first[DblBits-1:NumReq];

  assign valid_o       = |req_i;

  // After an accepted grant at index g the mask covers the positions above g (none if g is the
  // last, which makes the unmasked half restart from position 0).
  if (NumReq > 1) begin : gen_mask_next
    logic     accept;
    req_vec_t above_gnt;
    assign accept    = valid_o && ready_i;
    assign above_gnt = prefix_or_req(gnt_o << 1);
    assign mask_d    = accept ? above_gnt : mask_q;
  end else begin : gen_mask_single
    // One requester: the mask has no effect, and acceptance matters only for the lock.
    assign mask_d = mask_q;
    logic unused_ready;
    assign unused_ready = ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  if (LockGrant) begin : gen_lock
    logic                            lock_q;
    logic                            lock_d;
    logic     [$bits(gnt_idx_o)-1:0] lock_idx_q;
    req_vec_t                        gnt_q;
    logic                            locked;

    // The locked grant is kept as an index and decoded, so that it is one-hot (or zero) from
    // any register state, also before the first reset.
    assign gnt_q  = req_vec_t'(1) << lock_idx_q;
    // The lock holds only while the locked requester still requests.
    assign locked = lock_q && |(gnt_q & req_i);
    assign gnt_o  = locked ? gnt_q : gnt_arb;
    assign lock_d = valid_o && !ready_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_q <= 1'b0;
      end else begin
        lock_q <= lock_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lock_d) begin
        lock_idx_q <= gnt_idx_o;
      end
    end
  end else begin : gen_no_lock
    assign gnt_o = gnt_arb;
  end

  dl_onehot_to_bin #(
    .Width(NumReq)
  ) u_gnt_idx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .onehot_i(gnt_o),
    .bin_o   (gnt_idx_o)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("dl_rr_arb: grant not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("dl_rr_arb: grant to a requester without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (gnt_o != '0))
  else $error("dl_rr_arb: valid does not match the grant");

  if (LockGrant) begin : gen_lock_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i |=> (req_i & $past(
      gnt_o
    )) != '0)
    else $error("dl_rr_arb: locked requester dropped its request");

    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i ##1 (req_i & $past(
      gnt_o
    )) != '0 |-> gnt_o == $past(
      gnt_o
    ))
    else $error("dl_rr_arb: locked grant changed before acceptance");
  end
`endif

endmodule
