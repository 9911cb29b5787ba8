// dl_fabric_mst_arb: arbiter of one AXI address channel (AR or AW) among NumSrc sources.
// Priority: a source waiting for at least age_limit_i cycles (age_limit_i != 0) is aged and ranks
// above every AxQOS, equal to the other aged ones; among the rest the highest AxQOS wins; ties go
// round-robin (dl_rr_arb).
// A source's AxQOS is its qos_in_i while in profile (in_profile_i) and its qos_out_i otherwise.
// The highest rank is found flat: a request is at the top when it is aged, or, with no aged
// request, when no other request has a higher AxQOS (one comparison per pair of sources, in
// parallel). Each source has a wait counter that counts the cycles it has been requesting
// without a grant (saturating), cleared at its grant; wait_o is the granted source's count, for
// the maximum-wait statistics.
// Latency: grant combinational from the requests; ready_i only moves the round-robin pointer
// and the counters. The caller presents a grant downstream only while downstream is ready.
// Timing: the in-profile bits come late (from each request's length); the four AxQOS
// comparisons of each pair of sources are made from the QOS_IN / QOS_OUT settings beside them,
// and the in-profile bits only select among them.
module dl_fabric_mst_arb #(
  parameter int unsigned NumSrc   = 4,
  parameter int unsigned WaitBits = 16,
  // derived, not to be set
  parameter int unsigned IdxBits  = (NumSrc > 1) ? $clog2(NumSrc) : 1
) (
  // clock and reset
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // requests with their AxQOS: in profile, and the AxQOS in and out of profile
  input  logic [  NumSrc-1:0]               req_i,
  input  logic [  NumSrc-1:0]               in_profile_i,
  input  logic [  NumSrc-1:0][         3:0] qos_in_i,
  input  logic [  NumSrc-1:0][         3:0] qos_out_i,
  input  logic [WaitBits-1:0]               age_limit_i,
  // the granted request is taken in this cycle
  input  logic                              ready_i,
  // grant
  output logic [  NumSrc-1:0]               gnt_o,
  output logic [ IdxBits-1:0]               gnt_idx_o,
  output logic                              valid_o,
  // wait counters: per source, and of the granted source
  output logic [  NumSrc-1:0][WaitBits-1:0] wait_o,
  output logic [WaitBits-1:0]               gnt_wait_o
);

  logic [NumSrc-1:0][WaitBits-1:0]      wait_q;
  logic [NumSrc-1:0]                    aged;
  logic                                 any_aged;
  logic [NumSrc-1:0]                    higher;  // another request has a higher AxQOS
  logic [NumSrc-1:0]                    top;
  // per pair (j, i): source j's AxQOS above source i's, for (j in profile, i in profile) =
  // 11, 10, 01, 00 (bit index {j, i})
  logic [NumSrc-1:0][  NumSrc-1:0][3:0] above;

  always_comb begin : aged_requests
    for (int unsigned i = 0; i < NumSrc; i++) begin
      aged[i] = (age_limit_i != '0) && (wait_q[i] >= age_limit_i);
    end
    any_aged = |(req_i & aged);
  end

  // From the settings only: off the path from the requests to the grant.
  always_comb begin : pair_compares
    for (int unsigned j = 0; j < NumSrc; j++) begin
      for (int unsigned i = 0; i < NumSrc; i++) begin
        above[j][i][3] = qos_in_i[j] > qos_in_i[i];
        above[j][i][2] = qos_in_i[j] > qos_out_i[i];
        above[j][i][1] = qos_out_i[j] > qos_in_i[i];
        above[j][i][0] = qos_out_i[j] > qos_out_i[i];
      end
    end
  end

  // Aged requests share the top rank, whatever their AxQOS, so that they go round-robin;
  // otherwise the requests with the highest AxQOS share it.
  always_comb begin : highest_rank
    for (int unsigned i = 0; i < NumSrc; i++) begin
      higher[i] = 1'b0;
      for (int unsigned j = 0; j < NumSrc; j++) begin
        higher[i] |= req_i[j] && above[j][i][{in_profile_i[j], in_profile_i[i]}];
      end
      top[i] = req_i[i] && (any_aged ? aged[i] : !higher[i]);
    end
  end

  dl_rr_arb #(
    .NumReq   (NumSrc),
    .LockGrant(1'b0)
  ) u_rr (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (top),
    .ready_i  (ready_i),
    .gnt_o    (gnt_o),
    .gnt_idx_o(gnt_idx_o),
    .valid_o  (valid_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : wait_regs
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumSrc; i++) begin
        if (gnt_o[i] && ready_i) begin
          wait_q[i] <= '0;
        end else if (req_i[i] && (wait_q[i] != '1)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end else if (!req_i[i]) begin
          wait_q[i] <= '0;
        end
      end
    end
  end

  assign wait_o = wait_q;
  // AND-OR by the one-hot grant, which is ready before its index.
  always_comb begin : granted_wait
    gnt_wait_o = '0;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      gnt_wait_o |= gnt_o[i] ? wait_q[i] : '0;
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  gnt_to_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  gnt_when_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (|req_i));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
