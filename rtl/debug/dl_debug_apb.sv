// dl_debug_apb: APB4 completer of the debug module on clk_fabric and the crossings of its
// accesses to clk_core. An access inside the register window (PADDR[31:9] = 0) crosses as one
// request (write, register number PADDR[8:2], write data) through a dl_cdc_handshake; its answer
// (read data) crosses back through a second one, and PREADY rises in the access phase once it
// is back. An access outside the window completes in its first access-phase cycle with PSLVERR
// and does not cross. One access is outstanding at a time (the APB protocol).
// Latency: about 2 x (SyncStages + 1) cycles of each clock per crossed access.
// Handshakes: core side request valid/ready, response valid/ready.
module dl_debug_apb #(
  parameter type apb_req_t  = logic,
  parameter type apb_resp_t = logic,
  parameter type dm_req_t   = logic,
  parameter type dm_rsp_t   = logic
) (
  // APB side (clk_fabric)
  input  logic      clk_fabric_i,
  input  logic      rst_fabric_ni,
  input  apb_req_t  apb_req_i,
  output apb_resp_t apb_resp_o,
  // core side (clk_core): the debug module register access
  input  logic      clk_i,
  input  logic      rst_ni,
  output logic      dm_req_valid_o,
  input  logic      dm_req_ready_i,
  output dm_req_t   dm_req_o,
  input  logic      dm_rsp_valid_i,
  output logic      dm_rsp_ready_o,
  input  dm_rsp_t   dm_rsp_i
);

  localparam int unsigned WindowLowBits = 9;  // PADDR[8:0]: 128 registers of 4 bytes

  typedef enum logic [1:0] {
    ApbIdle,   // no access, or the setup phase of one
    ApbCross,  // the request is crossing or being answered
    ApbDone    // the answer is back (or the access is a hole): PREADY in the access phase
  } apb_state_e;

  apb_state_e        apb_state_q;
  apb_state_e        apb_state_d;
  logic              hole_q;
  logic       [31:0] rdata_q;

  logic              access;
  logic              in_window;
  logic              src_valid;
  logic              src_ready;
  dm_req_t           src_req;
  logic              back_valid;
  dm_rsp_t           back_rsp;

  // PSTRB and PPROT are ignored (debug-module specification, Clocks and the APB side).
  logic              unused_apb;
  assign unused_apb = ^{apb_req_i.pstrb, apb_req_i.pprot};

  assign access    = apb_req_i.psel;
  assign in_window = (apb_req_i.paddr[31:WindowLowBits] == '0);

  always_comb begin : proc_src_req
    src_req       = '0;
    src_req.write = apb_req_i.pwrite;
    src_req.addr  = apb_req_i.paddr[WindowLowBits-1:2];
    src_req.wdata = apb_req_i.pwdata;
  end

  // The request is offered from the setup phase on; its payload is the APB one, which the
  // requester holds until PREADY.
  assign src_valid = (apb_state_q == ApbIdle) && access && in_window;

  always_comb begin : proc_apb_next
    apb_state_d = apb_state_q;
    case (apb_state_q)
      ApbIdle: begin
        if (access && !in_window) begin
          apb_state_d = ApbDone;
        end else if (src_valid && src_ready) begin
          apb_state_d = ApbCross;
        end
      end
      ApbCross: begin
        if (back_valid) begin
          apb_state_d = ApbDone;
        end
      end
      ApbDone: begin
        if (apb_req_i.penable) begin
          apb_state_d = ApbIdle;
        end
      end
      default: apb_state_d = ApbIdle;
    endcase
  end

  always_ff @(posedge clk_fabric_i or negedge rst_fabric_ni) begin : proc_apb_state
    if (!rst_fabric_ni) begin
      apb_state_q <= ApbIdle;
      hole_q      <= 1'b0;
    end else begin
      apb_state_q <= apb_state_d;
      if (apb_state_q == ApbIdle) begin
        hole_q <= access && !in_window;
      end
    end
  end

  always_ff @(posedge clk_fabric_i) begin : proc_apb_rdata
    if ((apb_state_q == ApbCross) && back_valid) begin
      rdata_q <= back_rsp.rdata;
    end
  end

  always_comb begin : proc_apb_resp
    apb_resp_o         = '0;
    apb_resp_o.pready  = (apb_state_q == ApbDone) && apb_req_i.penable;
    apb_resp_o.pslverr = (apb_state_q == ApbDone) && apb_req_i.penable && hole_q;
    apb_resp_o.prdata  = (apb_state_q == ApbDone) && !hole_q ? rdata_q : '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------------

  dl_cdc_handshake #(
    .data_t(dm_req_t)
  ) u_req_cdc (
    .src_clk_i  (clk_fabric_i),
    .src_rst_ni (rst_fabric_ni),
    .src_valid_i(src_valid),
    .src_ready_o(src_ready),
    .src_data_i (src_req),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_valid_o(dm_req_valid_o),
    .dst_ready_i(dm_req_ready_i),
    .dst_data_o (dm_req_o)
  );

  dl_cdc_handshake #(
    .data_t(dm_rsp_t)
  ) u_rsp_cdc (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_valid_i(dm_rsp_valid_i),
    .src_ready_o(dm_rsp_ready_o),
    .src_data_i (dm_rsp_i),
    .dst_clk_i  (clk_fabric_i),
    .dst_rst_ni (rst_fabric_ni),
    .dst_valid_o(back_valid),
    .dst_ready_i(apb_state_q == ApbCross),
    .dst_data_o (back_rsp)
  );

`ifndef SYNTHESIS
  // PREADY only in the access phase of a selected transfer.
  a_pready_access :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni)
      apb_resp_o.pready |-> apb_req_i.psel && apb_req_i.penable);
  // An answer crosses back only for the request in flight.
  a_answer_in_flight :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni)
      back_valid |-> apb_state_q == ApbCross);
  // The APB requester holds its transfer while it waits.
  a_apb_stable :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni)
      (apb_state_q == ApbCross) |-> apb_req_i.psel && $stable(
    apb_req_i.paddr
  ) && $stable(
    apb_req_i.pwrite
  ));
`endif

endmodule
