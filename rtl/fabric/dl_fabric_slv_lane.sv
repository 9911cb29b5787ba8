// dl_fabric_slv_lane: lane stage of one engine of the AXI slave port (clk_core side).
// Holds one scratchpad beat as two lane requests in flops and presents them on the two lanes
// (valid/gnt; the bank arbiter grants in the same cycle, so the requests start at flops). load_i
// takes a beat: need_i names the lanes it needs (at least one), beat_addr_i its 8-byte-aligned
// window address, we_i, be_i (lane l: bits 4l+3..4l), wdata_i (lane l: bits 32l+31..32l),
// class_i, and tag_i, the engine's record of the beat, returned on tag_o while it is staged.
// Lane 0 requests the low word (SpmBase + beat address), lane 1 the next word. Each lane's valid
// is cleared by its grant, so a lane granted before its partner drops its request and waits;
// block_i withdraws both requests for a cycle without clearing them. done_o is 1 in the cycle the
// beat's last lanes are granted; free_o (empty or done) allows the next load in that cycle, so
// beats follow at one per cycle.
// Latency: the requests leave from flops from the cycle after load_i; busy_o from flops; done_o
// and free_o combinational from lane_gnt_i.
module dl_fabric_slv_lane #(
  parameter  type         spm_req_t = dl_pkg::dl_spm_req_t,
  parameter  type         tag_t     = logic,
  localparam int unsigned AddrBits  = dl_pkg::SlvWindowBits - 3,
  localparam int unsigned ClsBits   = dl_pkg::ClassBits
) (
  // clock and reset
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // beat to load (valid in the cycle of load_i)
  input  logic                    load_i,
  input  logic     [         1:0] need_i,
  input  logic     [AddrBits-1:0] beat_addr_i,       // window address bits 23..3
  input  logic                    we_i,
  input  logic     [         7:0] be_i,
  input  logic     [        63:0] wdata_i,
  input  logic     [ ClsBits-1:0] class_i,
  input  tag_t                    tag_i,
  // staged beat
  output logic                    busy_o,            // a lane of the staged beat waits
  output logic                    done_o,            // its last lanes are granted in this cycle
  output logic                    free_o,            // may load in this cycle
  output tag_t                    tag_o,
  // scratchpad lanes (valid/gnt)
  input  logic                    block_i,           // withdraw both requests in this cycle
  output logic     [         1:0] lane_req_valid_o,
  output spm_req_t [         1:0] lane_req_o,
  input  logic     [         1:0] lane_gnt_i
);

  logic     [1:0] valid_q;  // lane l of the staged beat waits for its grant
  spm_req_t [1:0] req_q;
  tag_t           tag_q;

  assign busy_o = |valid_q;
  assign done_o = busy_o && ((valid_q & ~lane_gnt_i) == 2'b00);
  assign free_o = !busy_o || done_o;

  // A grant comes only to a presented request (asserted), so the grant alone clears the valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_valid
    if (!rst_ni) begin
      valid_q <= 2'b00;
    end else if (load_i) begin
      valid_q <= need_i;
    end else begin
      valid_q <= valid_q & ~lane_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin : proc_req
    if (load_i) begin
      tag_q <= tag_i;
      for (int unsigned l = 0; l < 2; l++) begin
        req_q[l]           <= '0;
        req_q[l].req.addr  <= dl_pkg::SpmBase | 32'({beat_addr_i, 1'(l), 2'b00});
        req_q[l].req.we    <= we_i;
        req_q[l].req.be    <= be_i[4*l+:4];
        req_q[l].req.wdata <= wdata_i[32*l+:32];
        req_q[l].req.amo   <= dl_pkg::AmoNone;
        req_q[l].qos_class <= class_i;
      end
    end
  end

  always_comb begin : proc_lane_req
    for (int unsigned l = 0; l < 2; l++) begin
      lane_req_valid_o[l] = valid_q[l] && !block_i;
      lane_req_o[l]       = req_q[l];
    end
  end

  assign tag_o = tag_q;

`ifndef SYNTHESIS
  // A beat loads only into a free stage and needs a lane.
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> free_o && (need_i != 2'b00))
  else $error("dl_fabric_slv_lane: beat loaded into a busy stage or without a lane");

  // No lane grant without a presented request.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_gnt_i & ~lane_req_valid_o) == '0)
  else $error("dl_fabric_slv_lane: lane grant without request");

  // A staged lane request holds until granted (only block_i may withdraw it for a cycle).
  for (genvar l = 0; l < 2; l++) begin : gen_stage_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[l] && !lane_gnt_i[l] && !load_i |=> valid_q[l] && $stable(
      req_q[l]
    ))
    else $error("dl_fabric_slv_lane: staged lane request changed before its grant");
  end
`endif

endmodule
