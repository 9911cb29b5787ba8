// dl_spm_arb: two-level QoS arbiter of one scratchpad bank among the scratchpad ports.
// Level 1: the urgent class (dl_pkg::UrgentClass), strict priority, round-robin among urgent
// requesters, except that after urgent_limit_i consecutive urgent grants with a level-2 request
// waiting one level-2 grant is forced. Level 2: aged requesters first (round-robin among them),
// else weighted round-robin over the classes (credits reloaded from class_weight_i when every
// requesting class has spent its credit), round-robin among the requesters of the chosen class.
// busy: the cycle after an RMW grant is the bank's write cycle; no grant then, no state change.
// Latency: gnt_o combinational from req_i, class_i, aged_i and registered state; the state
// moves at the clock edge. The algorithm is specified in the interconnect document, section
// Per-bank arbiter. cancel never reaches this module: grants do not depend on cancels.
// Timing: the decision is the first requester in one priority order of the port categories
// (urgent, aged, the weighted classes) and, inside a category, of its round-robin pointer. The
// order is precomputed from registers and the quasi-static configuration (class precedence from
// credits, weights and class pointer); the level-2-due flag is a register (due_q), set at each
// edge from the run counter's next value and the limit of the cycle that ends there, so that
// urgent_limit_i does not reach gnt_o (a new limit acts one cycle after it is written);
// the request path is the category AND, one masked first-one search per category in parallel,
// the category gates (any-request flags under the precomputed order) and one AND-OR over the
// categories into gnt_o. Kept as a module of its own in synthesis (keep_hierarchy), so that the
// mapper, which sees no port budget, builds the grant for delay against the arbiter's own paths
// rather than relaxing it against the longest paths of the scratchpad.
(* keep_hierarchy *)
module dl_spm_arb #(
  parameter  dl_pkg::dl_cfg_t Cfg     = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     NumReq  = dl_pkg::dl_spm_ports(Cfg),
  localparam int unsigned     ClsBits = dl_pkg::ClassBits
) (
  // clock and reset
  input logic clk_i,
  input logic rst_ni,
  // requests of this bank, one per scratchpad port
  input logic [NumReq-1:0] req_i,
  input logic [NumReq-1:0][ClsBits-1:0] class_i,  // already limited to NumClasses-1
  input logic [NumReq-1:0] rmw_i,  // the request is a read-modify-write
  input logic [NumReq-1:0] aged_i,  // waited the aging threshold or more
  // configuration
  input logic [dl_pkg::MaxClasses-1:0][7:0] class_weight_i,
  input logic [7:0] urgent_limit_i,
  // grant
  output logic [NumReq-1:0] gnt_o,
  output logic busy_o  // second cycle of an RMW
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_spm_arb: invalid configuration");
  end

  localparam int unsigned NumCls = Cfg.NumClasses;
  localparam int unsigned NumL2 = NumCls - 1;  // weighted classes 1 .. NumCls-1, index j = c - 1

  typedef logic [NumReq-1:0] req_vec_t;
  typedef logic [NumL2-1:0] cls_vec_t;

  // First requester of x in the order of a round-robin pointer given as the thermometer mask of
  // the positions at or after it (the search of dl_rr_arb, written per position): a requester at
  // or after the pointer is first when no masked requester lies below it; one before the
  // pointer when no masked requester exists and no requester lies below it.
  function automatic req_vec_t rr_first(req_vec_t x, req_vec_t mask);
    req_vec_t xm;
    req_vec_t first;
    logic     below;
    logic     below_m;
    xm = x & mask;
    for (int unsigned p = 0; p < NumReq; p++) begin
      below   = 1'b0;
      below_m = 1'b0;
      for (int unsigned q = 0; q < p; q++) begin
        below |= x[q];
        below_m |= xm[q];
      end
      first[p] = x[p] && (mask[p] ? !below_m : ((xm == '0) && !below));
    end
    return first;
  endfunction

  // a >= b as a tree of (greater, equal) pairs, three levels for 8 bits, into the level-2-due
  // register.
  function automatic logic at_least(logic [7:0] a, logic [7:0] b);
    logic [7:0] gt;
    logic [7:0] eq;
    for (int unsigned i = 0; i < 8; i++) begin
      gt[i] = a[i] && !b[i];
      eq[i] = (a[i] == b[i]);
    end
    for (int unsigned span = 1; span < 8; span = span * 2) begin
      for (int unsigned i = 0; i < 8; i += 2 * span) begin
        // the upper part decides unless it is equal
        gt[i] = gt[i+span] || (eq[i+span] && gt[i]);
        eq[i] = eq[i+span] && eq[i];
      end
    end
    return gt[0] || eq[0];
  endfunction

  // Thermometer of the positions above the one-hot grant: the pointer mask after that grant.
  function automatic req_vec_t mask_after(req_vec_t gnt);
    req_vec_t mask;
    mask = '0;
    for (int unsigned p = 1; p < NumReq; p++) begin
      mask[p] = mask[p-1] || gnt[p-1];
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------

  logic                      busy_q;
  logic     [      7:0]      run_q;  // consecutive urgent grants with a level-2 request waiting
  logic     [      7:0]      run_d;
  logic                      due_q;  // run_q >= max(L, 1), L of the cycle before
  logic                      due_d;
  req_vec_t                  umask_q;  // round-robin pointers as thermometer masks: urgent,
  req_vec_t                  umask_d;
  req_vec_t                  amask_q;  // aged,
  req_vec_t                  amask_d;
  req_vec_t [NumL2-1:0]      cmask_q;  // per weighted class
  req_vec_t [NumL2-1:0]      cmask_d;
  logic     [NumL2-1:0][7:0] credit_q;
  logic     [NumL2-1:0][7:0] credit_d;
  cls_vec_t                  kmask_q;  // class pointer: thermometer of positions at or after it
  cls_vec_t                  kmask_d;

  // ---------------------------------------------------------------------------------------------
  // Ahead of the requests: from registers and the quasi-static configuration
  // ---------------------------------------------------------------------------------------------

  // Level 2 is due after Leff = max(L, 1) urgent grants in a row; L = 0 acts as 1, so the limit
  // can never switch level 2 off and starve it. The flag is the register due_q (next state).
  logic                      force_due;
  assign force_due = due_q;

  // Class precedence of the weighted round-robin: the chosen class is the first present class in
  // the order (tier, class pointer), tier 0 = credit left, tier 1 = no credit and a weight above
  // 0, tier 2 = neither. This equals the document's choice: E (present with credit) if not
  // empty, else the present ones with a weight, else all present ones, first from kptr.
  cls_vec_t             credit_left;
  cls_vec_t             weight_set;
  cls_vec_t [NumL2-1:0] class_ahead;  // class_ahead[k][j]: class j goes before class k

  always_comb begin : proc_class_order
    for (int unsigned j = 0; j < NumL2; j++) begin
      credit_left[j] = (credit_q[j] != 8'd0);
      weight_set[j]  = (class_weight_i[j+1] != 8'd0);
    end
    for (int unsigned k = 0; k < NumL2; k++) begin
      for (int unsigned j = 0; j < NumL2; j++) begin
        logic tier_before;
        logic tier_same;
        logic ptr_before;
        tier_before = (credit_left[j] && !credit_left[k])
                   || (!credit_left[j] && !credit_left[k] && weight_set[j] && !weight_set[k]);
        tier_same = (credit_left[j] == credit_left[k])
                 && (credit_left[j] || (weight_set[j] == weight_set[k]));
        ptr_before = (kmask_q[j] && !kmask_q[k]) || ((kmask_q[j] == kmask_q[k]) && (j < k));
        class_ahead[k][j] = (j != k) && (tier_before || (tier_same && ptr_before));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request path: categories, searches, category gates
  // ---------------------------------------------------------------------------------------------

  // Categories of a requester: urgent; aged (level 2 with the aged flag); weighted class j (level
  // 2, not aged). The weighted round-robin is used only when no aged requester is present, so
  // leaving the aged ones out of the classes does not change its choice.
  req_vec_t             urgent_req;
  req_vec_t             level2_req;
  req_vec_t             aged_req;
  req_vec_t [NumL2-1:0] wrr_req;
  logic                 has_urgent;
  logic                 has_level2;
  logic                 has_aged;
  cls_vec_t             class_present;

  // The category of each port is decoded from its class and aged flag alone, the same for every
  // bank (shared after flattening); the bank's request then enters with one AND.
  req_vec_t             is_urgent;
  req_vec_t             is_aged;
  req_vec_t [NumL2-1:0] is_wrr;

  always_comb begin : proc_categories
    for (int unsigned p = 0; p < NumReq; p++) begin
      is_urgent[p] = (class_i[p] == ClsBits'(dl_pkg::UrgentClass));
      is_aged[p]   = !is_urgent[p] && aged_i[p];
      for (int unsigned j = 0; j < NumL2; j++) begin
        is_wrr[j][p] = !aged_i[p] && (class_i[p] == ClsBits'(j + 1));
      end
    end
    urgent_req = req_i & is_urgent;
    level2_req = req_i & ~is_urgent;
    aged_req   = req_i & is_aged;
    for (int unsigned j = 0; j < NumL2; j++) begin
      wrr_req[j] = req_i & is_wrr[j];
    end
    has_urgent = |urgent_req;
    has_level2 = |level2_req;
    has_aged   = |aged_req;
    for (int unsigned j = 0; j < NumL2; j++) begin
      class_present[j] = |wrr_req[j];
    end
  end

  // The searches of every category in parallel.
  req_vec_t             urgent_first;
  req_vec_t             aged_first;
  req_vec_t [NumL2-1:0] wrr_first;

  always_comb begin : proc_searches
    urgent_first = rr_first(urgent_req, umask_q);
    aged_first   = rr_first(aged_req, amask_q);
    for (int unsigned j = 0; j < NumL2; j++) begin
      wrr_first[j] = rr_first(wrr_req[j], cmask_q[j]);
    end
  end

  // A weighted class wins when no present class goes before it.
  cls_vec_t class_win;

  always_comb begin : proc_class_win
    for (int unsigned k = 0; k < NumL2; k++) begin
      class_win[k] = (class_present & class_ahead[k]) == '0;
    end
  end

  // Category gates: a category's search gives the grant when no category before it in the
  // bank's order has a requester. The order is urgent, aged, the weighted classes by
  // precedence; with level 2 due it is aged, the weighted classes, urgent. Each gate is an OR
  // of "any" flags under conditions from registers (busy_q, the class precedence) and
  // force_due, so that every search reaches the grant through one AND and one OR over the
  // categories, and the bank's grant through one OR over the banks in the scratchpad.
  logic     urgent_open;
  logic     aged_open;
  cls_vec_t wrr_open;
  logic     level1_first;  // urgent requesters go before level 2 in this cycle

  assign level1_first = !force_due;

  always_comb begin : proc_gates
    urgent_open = !busy_q && !(force_due && has_level2);
    aged_open   = !busy_q && !(level1_first && has_urgent);
    for (int unsigned k = 0; k < NumL2; k++) begin
      wrr_open[k] = !busy_q && !has_aged && !(level1_first && has_urgent) && class_win[k];
    end
  end

  always_comb begin : proc_gnt
    gnt_o = (urgent_open ? urgent_first : '0) | (aged_open ? aged_first : '0);
    for (int unsigned k = 0; k < NumL2; k++) begin
      gnt_o |= wrr_open[k] ? wrr_first[k] : '0;
    end
  end

  assign busy_o = busy_q;

  // ---------------------------------------------------------------------------------------------
  // Next state (off the request-to-grant path)
  // ---------------------------------------------------------------------------------------------

  // The decisions by category, read back from gnt_o: the grant then lies on the arbiter's
  // longest paths (into the pointers, credits, run counter and busy), so that the mapper builds
  // it for delay instead of relaxing it against those paths. The decisions of the specification's
  // steps, from the category flags alone, are checked against these in the assertions below.
  logic     grant_urgent;
  logic     grant_level2;
  logic     grant_aged;
  cls_vec_t class_pick;  // one-hot chosen weighted class, zero unless the weighted search won
  logic     grant_wrr;
  logic     reload;
  logic     rmw_granted;

  req_vec_t mask_after_gnt;  // the pointer mask after the granted port

  // The grant implies the request, so the category of the granted port is read from the class
  // decode alone: the request vectors, on the request-to-grant path, carry no load of it.
  always_comb begin : proc_won
    grant_urgent = (gnt_o & is_urgent) != '0;
    grant_aged   = (gnt_o & is_aged) != '0;
    for (int unsigned j = 0; j < NumL2; j++) begin
      class_pick[j] = (gnt_o & is_wrr[j]) != '0;
    end
    grant_wrr    = class_pick != '0;
    grant_level2 = grant_aged || grant_wrr;
    // Every requesting class has spent its credit (no aged requester while grant_wrr).
    reload = (class_present & credit_left) == '0;
    rmw_granted = (gnt_o & rmw_i) != '0;
    mask_after_gnt = mask_after(gnt_o);
  end

  always_comb begin : proc_run
    run_d = run_q;
    if (grant_urgent) begin
      run_d = !has_level2 ? 8'd0 : ((run_q == 8'hFF) ? run_q : run_q + 8'd1);
    end else if (grant_level2) begin
      run_d = 8'd0;
    end
  end

  // The level-2-due flag of the next cycle: the compare of the run counter's next value with
  // the limit of this cycle, registered (the limit's compare stays off the grant path).
  assign due_d = (run_d != 8'd0) && at_least(run_d, urgent_limit_i);

  // A pointer moves past the granted port only when its own search gave the grant.
  always_comb begin : proc_masks
    umask_d = grant_urgent ? mask_after_gnt : umask_q;
    amask_d = grant_aged ? mask_after_gnt : amask_q;
    for (int unsigned j = 0; j < NumL2; j++) begin
      cmask_d[j] = class_pick[j] ? mask_after_gnt : cmask_q[j];
    end
  end

  // The class pointer moves past the chosen class when the weighted round-robin wins the bank.
  if (NumL2 > 1) begin : gen_class_ptr
    always_comb begin : proc_kmask
      kmask_d = kmask_q;
      if (grant_wrr) begin
        kmask_d = '0;
        for (int unsigned j = 1; j < NumL2; j++) begin
          kmask_d[j] = kmask_d[j-1] || class_pick[j-1];
        end
      end
    end
  end else begin : gen_class_single
    assign kmask_d = kmask_q;
  end

  always_comb begin : proc_credit
    credit_d = credit_q;
    if (grant_wrr) begin
      for (int unsigned j = 0; j < NumL2; j++) begin
        if (reload) begin
          credit_d[j] = class_weight_i[j+1];
          if (class_pick[j] && (class_weight_i[j+1] != 8'd0)) begin
            credit_d[j] = class_weight_i[j+1] - 8'd1;
          end
        end else if (class_pick[j]) begin
          credit_d[j] = credit_q[j] - 8'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      run_q    <= '0;
      due_q    <= 1'b0;
      credit_q <= '0;
      kmask_q  <= '1;
      umask_q  <= '1;
      amask_q  <= '1;
      cmask_q  <= '1;
    end else begin
      busy_q   <= rmw_granted;
      run_q    <= run_d;
      due_q    <= due_d;
      credit_q <= credit_d;
      kmask_q  <= kmask_d;
      umask_q  <= umask_d;
      amask_q  <= amask_d;
      cmask_q  <= cmask_d;
    end
  end

`ifndef SYNTHESIS
  logic     force_level2;
  // The specification's decisions (steps 2 to 5), from the category flags and searches alone.
  logic     step_urgent;
  logic     step_level2;
  logic     step_aged;
  logic     step_wrr;
  cls_vec_t step_class;
  req_vec_t decided_gnt;  // the grant of those decisions

  assign force_level2 = has_level2 && force_due;

  always_comb begin
    step_urgent = !busy_q && has_urgent && !force_level2;
    step_level2 = !busy_q && has_level2 && !step_urgent;
    step_aged   = step_level2 && has_aged;
    step_wrr    = step_level2 && !has_aged;
    for (int unsigned j = 0; j < NumL2; j++) begin
      step_class[j] = step_wrr && class_present[j] && class_win[j];
    end
    decided_gnt = step_urgent ? urgent_first : (step_aged ? aged_first : '0);
    for (int unsigned j = 0; j < NumL2; j++) begin
      decided_gnt |= step_class[j] ? wrr_first[j] : '0;
    end
  end

  // The registered level-2-due flag is the compare of the current run with the current limit
  // while the limit is unchanged (step 3 of the specification).
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(
    urgent_limit_i
  ) |-> due_q == ((run_q != 8'd0) && at_least(
    run_q, urgent_limit_i
  )))
  else $error("dl_spm_arb: registered level-2-due flag differs from the run compare");

  // The decisions read back from the grant are the specification's.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (grant_urgent == step_urgent) && (grant_level2 == step_level2)
                   && (grant_aged == step_aged) && (grant_wrr == step_wrr)
                   && (class_pick == step_class))
  else $error("dl_spm_arb: decisions read back from the grant differ from the category flags");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("dl_spm_arb: grant not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("dl_spm_arb: grant to a port without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> gnt_o == '0)
  else $error("dl_spm_arb: grant in the write cycle of an RMW");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q && (req_i != '0) |-> gnt_o != '0)
  else $error("dl_spm_arb: idle bank with requests granted nothing");

  // The grant path and the decisions that move the pointers, credits and run counter agree.
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o == decided_gnt)
  else $error("dl_spm_arb: grant differs from the category decision");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !busy_q && has_urgent && !force_level2 |-> (gnt_o & urgent_req) != '0)
  else $error("dl_spm_arb: urgent request passed over");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !busy_q && force_level2 |-> (gnt_o & level2_req) != '0)
  else $error("dl_spm_arb: forced level-2 grant missing");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   has_aged && ((gnt_o & level2_req) != '0) |-> (gnt_o & aged_req) != '0)
  else $error("dl_spm_arb: aged requester passed over in level 2");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & rmw_i) != '0 |=> busy_q)
  else $error("dl_spm_arb: RMW grant without its busy cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & rmw_i) == '0 |=> !busy_q)
  else $error("dl_spm_arb: busy cycle without an RMW grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(class_pick))
  else $error("dl_spm_arb: class selection not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(class_win & class_present))
  else $error("dl_spm_arb: more than one weighted class wins");

  // The precomputed class order is a strict order: never both j before k and k before j.
  for (genvar k = 0; k < NumL2; k++) begin : gen_order_assert
    for (genvar j = 0; j < NumL2; j++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(class_ahead[k][j] && class_ahead[j][k]))
      else $error("dl_spm_arb: class order not antisymmetric");
    end
  end
`endif

endmodule
