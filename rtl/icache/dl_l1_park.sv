// dl_l1_park: park buffer of dl_l1 for lookups that miss and cannot go on yet (no free MSHR, or
// the line's refill has started, or the slot already waits on it), so that the lookups behind
// them, hits in particular, are not held up. An ordered list of Depth entries, each with a
// retry flag and a first flag: an entry pushed with push_first_i goes behind the flagged
// entries and ahead of the others, which then take the flag (so no entry is passed twice);
// one pushed without it goes to the tail; age_i flags every entry. An entry may be retried
// once something it can wait for has changed: a refill ended (wake_i) after it was parked, or
// the entry ahead of it was retried; one pushed with push_ready_i (it waits only for the
// entries ahead) at once. The user retries the head (head_valid_o with head_ready_o) by popping
// it into its lookup stage and, if it still cannot go on, parks it again with push_head_i: it
// returns to the front of its group (the head if flagged), passing no entry. Push and pop may
// share a cycle when full (the push is placed after the shift). Every entry is visible.
// Latency: an entry pushed in cycle t is at the head from t+1 at the earliest; flags are
// registered.
module dl_l1_park #(
  parameter type         entry_t = logic,
  parameter int unsigned Depth   = 2
) (
  // clock and reset
  input logic clk_i,
  input logic rst_ni,
  // park a lookup; legal only while space_o
  input logic push_i,
  input entry_t push_entry_i,
  input logic push_ready_i,
  input logic push_first_i,
  input logic push_head_i,  // a retried head parked again: the front of its group
  output logic space_o,
  // every parked entry takes the first flag
  input logic age_i,
  // a refill ended this cycle
  input logic wake_i,
  // head entry, and its removal into the lookup stage
  output logic head_valid_o,
  output logic head_ready_o,
  output entry_t head_entry_o,
  input logic pop_i,
  // some entry is parked; every entry, head first
  output logic any_o,
  output logic [Depth-1:0] valid_o,
  output logic [Depth-1:0] first_o,
  output entry_t [Depth-1:0] entries_o
);

  if (Depth < 1) begin : gen_depth_check
    $fatal(1, "dl_l1_park: Depth must be at least 1");
  end

  entry_t [Depth-1:0] entry_q;
  entry_t [Depth-1:0] entry_d;
  logic   [Depth-1:0] valid_q;
  logic   [Depth-1:0] valid_d;
  logic   [Depth-1:0] ready_q;
  logic   [Depth-1:0] ready_d;
  logic   [Depth-1:0] first_q;
  logic   [Depth-1:0] first_d;

  // Pop shifts every entry one place toward the head. A push is placed after the shift: behind
  // every entry with the first flag if it has the flag itself (the entries behind move one place
  // back), else in the first free place; so flagged entries stay ahead, each group in push
  // order. The entries left behind a popped head may be retried next.
  always_comb begin : next_state
    int unsigned place;
    logic        found;
    entry_d = entry_q;
    valid_d = valid_q;
    first_d = first_q;
    ready_d = ready_q | ({Depth{wake_i}} & valid_q);
    if (pop_i) begin
      for (int unsigned i = 0; i + 1 < Depth; i++) begin
        entry_d[i] = entry_q[i+1];
        valid_d[i] = valid_q[i+1];
        first_d[i] = first_q[i+1];
        ready_d[i] = valid_q[i+1];
      end
      valid_d[Depth-1] = 1'b0;
      first_d[Depth-1] = 1'b0;
      ready_d[Depth-1] = 1'b0;
    end
    place = Depth - 1;
    found = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (!found && (!valid_d[i] || ((push_first_i || push_head_i) && !first_d[i]) ||
                     (push_head_i && push_first_i))) begin
        place = i;
        found = 1'b1;
      end
    end
    if (push_i) begin
      for (int unsigned i = Depth - 1; i > 0; i--) begin
        if (i > place) begin
          entry_d[i] = entry_d[i-1];
          valid_d[i] = valid_d[i-1];
          first_d[i] = first_d[i-1];
          ready_d[i] = ready_d[i-1];
        end
      end
      entry_d[place] = push_entry_i;
      valid_d[place] = 1'b1;
      first_d[place] = push_first_i;
      ready_d[place] = wake_i || push_ready_i;
    end
    // The entries a flagged push passes take the flag, so no entry is passed twice. A retried
    // head that parks again returns to where it was and passes nobody.
    if ((push_i && push_first_i && !push_head_i) || age_i) begin
      first_d = valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
      first_q <= '0;
    end else begin
      valid_q <= valid_d;
      ready_q <= ready_d;
      first_q <= first_d;
    end
  end

  always_ff @(posedge clk_i) begin : entry_regs
    if (push_i || pop_i) begin
      entry_q <= entry_d;
    end
  end

  assign space_o      = !valid_q[Depth-1];
  assign head_valid_o = valid_q[0];
  assign head_ready_o = valid_q[0] && ready_q[0];
  assign head_entry_o = entry_q[0];
  assign any_o        = |valid_q;
  assign valid_o      = valid_q;
  assign first_o      = first_q;
  assign entries_o    = entry_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> space_o || pop_i);
  pop_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_ready_o);
  entries_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((valid_q + 1'b1) & valid_q) == '0);
  // flagged entries form the front of the list
  first_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (((first_q & valid_q) + 1'b1) & (first_q & valid_q)) == '0);
  first_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (first_q & ~valid_q) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
