// dl_reg_rsp: the response stage of a register-bus target that answers each request from its
// own registers. It takes a request when no response waits or the waiting one is taken in the
// same cycle (req_ready_o), and registers the accepted request's answer: read_data_i (0 for a
// write), the error flag !read_ok_i and the request's source. The target decodes the request
// itself and gives read_data_i and read_ok_i in the accepting cycle (accept_o), in which its
// writes take effect.
// Latency: the response one cycle after acceptance; one response in flight. With
// ReadyWhileTaken = 0 a request is taken only while no response waits (req_ready_o from the
// register alone), so back-to-back requests take two cycles each.
// Handshakes: req_valid_i/req_ready_o and rsp_valid_o/rsp_ready_i (valid/ready; a response
// holds, unchanged, until it is taken). rsp_t needs the fields rdata, err and src.
module dl_reg_rsp #(
  parameter type         rsp_t           = dl_pkg::dl_reg_rsp_t,
  parameter int unsigned SrcBits         = dl_pkg::RegSrcBits,
  // 1: a request is taken in the cycle in which the waiting response is taken
  parameter bit          ReadyWhileTaken = 1'b1
) (
  input  logic               clk_i,
  // disable iff in the assertions counts as a synchronous use of this reset
  // verilator lint_off SYNCASYNCNET
  input  logic               rst_ni,
  // verilator lint_on SYNCASYNCNET
  // request side
  input  logic               req_valid_i,
  input  logic               req_we_i,
  input  logic [SrcBits-1:0] req_src_i,
  output logic               req_ready_o,
  output logic               accept_o,
  // the target's answer to the request of the accepting cycle
  input  logic [       31:0] read_data_i,
  input  logic               read_ok_i,
  // response side
  output logic               rsp_valid_o,
  input  logic               rsp_ready_i,
  output rsp_t               rsp_o
);

  if (SrcBits < 1) begin : gen_src_check
    $fatal(1, "dl_reg_rsp: SrcBits must be at least 1");
  end
  if ($bits(rsp_o.src) != SrcBits) begin : gen_rsp_check
    $fatal(1, "dl_reg_rsp: rsp_t.src must have SrcBits bits");
  end

  logic rsp_pending_q;
  rsp_t rsp_q;

  assign req_ready_o = !rsp_pending_q || (ReadyWhileTaken && rsp_ready_i);
  assign accept_o    = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_valid
    if (!rst_ni) begin
      rsp_pending_q <= 1'b0;
    end else if (accept_o) begin
      rsp_pending_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_data
    if (accept_o) begin
      rsp_q.rdata <= req_we_i ? '0 : read_data_i;
      rsp_q.err   <= !read_ok_i;
      rsp_q.src   <= req_src_i;
    end
  end

  assign rsp_valid_o = rsp_pending_q;
  assign rsp_o       = rsp_q;

`ifndef SYNTHESIS
  // A response holds until it is taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
    rsp_o
  ))
  else $error("dl_reg_rsp: response changed before it was taken");
  // A request is taken only with room for its response.
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_o |-> !rsp_valid_o || rsp_ready_i)
  else $error("dl_reg_rsp: request taken while a response waits");
`endif

endmodule
