// dl_fabric_slv_rd: read engine of the AXI slave port (clk_core side of the crossings).
// Takes one AR burst at a time (the next in the cycle its last beat is staged or issues).
// Scratchpad beats are loaded into a lane stage (dl_fabric_slv_lane) whose requests leave from
// flops (valid/gnt; a lane granted before its partner waits); a lane's data arrives the cycle
// after its grant and is held until the beat is complete. The beat is emitted the cycle after its last
// lane's grant, from the live response or the held word. Register and error beats wait for an
// empty lane stage. Register beats read one word at a time, low word first, each waiting for its
// response, and are emitted the cycle after the last response (SLVERR if any word answered
// err). Error beats carry no access.
// Emitted beats enter a four-entry dl_fifo_sync and then the R FIFO; a beat may be staged only
// while usage + (beat awaiting emission) + (staged beat) < 4, and an error or register beat
// start only while usage + (beat awaiting emission) < 4, because lane responses cannot be
// stalled. Responses leave in burst and beat order.
// reg_beat_end_o pulses when a register beat finishes, so the port sharing can rotate.
module dl_fabric_slv_rd #(
  parameter  dl_pkg::dl_cfg_t        Cfg           = dl_pkg::DlCfgFlowOffload,
  parameter  type                    ar_chan_t     = logic,
  parameter  type                    r_chan_t      = logic,
  parameter  type                    spm_req_t     = dl_pkg::dl_spm_req_t,
  parameter  type                    spm_rsp_t     = dl_pkg::dl_spm_rsp_t,
  parameter  type                    reg_req_t     = dl_pkg::dl_reg_req_t,
  parameter  type                    reg_rsp_t     = dl_pkg::dl_reg_rsp_t,
  parameter  logic            [15:0] PagePresent   = 16'h01FF,
  parameter  bit                     WqPushPresent = 1'b0,
  localparam int unsigned            ClsBits       = dl_pkg::ClassBits
) (
  // clock and reset
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // class of a lane access by AxQOS
  input  logic     [15:0][ClsBits-1:0] axqos_class_map_i,
  // AXI channels after the crossing
  input  logic                         ar_valid_i,
  input  ar_chan_t                     ar_i,
  output logic                         ar_ready_o,
  output logic                         r_valid_o,
  output r_chan_t                      r_o,
  input  logic                         r_ready_i,
  // scratchpad lanes (valid/gnt, response the cycle after the grant)
  output logic     [ 1:0]              lane_req_valid_o,
  output spm_req_t [ 1:0]              lane_req_o,
  input  logic     [ 1:0]              lane_gnt_i,
  input  logic     [ 1:0]              lane_rsp_valid_i,
  input  spm_rsp_t [ 1:0]              lane_rsp_i,
  // register path (valid/ready, response valid)
  output logic                         reg_req_valid_o,
  output reg_req_t                     reg_req_o,
  output logic     [ 7:0]              reg_req_page_o,
  input  logic                         reg_req_ready_i,
  input  logic                         reg_rsp_valid_i,
  input  reg_rsp_t                     reg_rsp_i,
  output logic                         reg_beat_end_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_fabric_slv_rd: invalid configuration");
  end

  import dl_fabric_slv_pkg::*;

  localparam int unsigned WinBits = dl_pkg::SlvWindowBits;
  localparam int unsigned HiBits = WinBits - 12;
  localparam int unsigned StageDepth = 4;
  localparam int unsigned UsageBits = $clog2(StageDepth + 1);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlv = 2'b10;
  localparam logic [1:0] RespDec = 2'b11;

  // ---------------------------------------------------------------------------------------------
  // Burst register
  // ---------------------------------------------------------------------------------------------

  logic                           act_q;
  logic      [$bits(ar_i.id)-1:0] id_q;
  logic      [        HiBits-1:0] addr_hi_q;
  logic      [              11:0] addr_lo_q;
  logic      [               7:0] left_q;
  logic      [               2:0] size_q;
  slv_kind_e                      kind_q;
  logic      [       ClsBits-1:0] cls_q;
  slv_kind_e                      ar_kind;
  logic                           ar_take;

  // A read of the push page is an SLVERR burst.
  dl_fabric_slv_decode #(
    .Cfg          (Cfg),
    .PagePresent  (PagePresent),
    .WqPushPresent(WqPushPresent)
  ) u_decode (
    .addr_i (ar_i.addr),
    .burst_i(ar_i.burst),
    .size_i (ar_i.size),
    .len_i  (ar_i.len),
    .write_i(1'b0),
    .kind_o (ar_kind)
  );

  logic [ 7:0] beat_mask;
  logic [11:0] next_addr_lo;
  logic [ 1:0] need;
  logic        is_last;
  logic        beat_issue;
  logic        room;  // the stage FIFO has room for one more emitted beat

  dl_fabric_slv_beat u_beat (
    .addr_i     (addr_lo_q),
    .size_i     (size_q),
    .mask_o     (beat_mask),
    .next_addr_o(next_addr_lo)
  );

  assign need    = {|beat_mask[7:4], |beat_mask[3:0]};
  assign is_last = (left_q == 8'd0);

  // ---------------------------------------------------------------------------------------------
  // Scratchpad beat
  // ---------------------------------------------------------------------------------------------

  // The staged beat's record: its needed lanes, last beat, ID.
  typedef struct packed {
    logic [1:0]                need;
    logic                      last;
    logic [$bits(ar_i.id)-1:0] id;
  } stage_tag_t;

  stage_tag_t load_tag;
  stage_tag_t stage_tag;
  logic       stage_busy;
  logic       stage_done;  // the staged beat's last lanes are granted now
  logic       stage_free;
  logic       stage_room;  // room for one more beat beside the staged one
  logic       spm_load;

  // The lane requests leave from the stage's flops (the bank arbiter grants them in the same
  // cycle); the stage takes the next beat in the cycle its last lane is granted.
  assign spm_load      = act_q && (kind_q == KindSpm) && stage_free && stage_room;
  assign load_tag.need = need;
  assign load_tag.last = is_last;
  assign load_tag.id   = id_q;

  dl_fabric_slv_lane #(
    .spm_req_t(spm_req_t),
    .tag_t    (stage_tag_t)
  ) u_lane (
    .clk_i,
    .rst_ni,
    .load_i     (spm_load),
    .need_i     (need),
    .beat_addr_i({addr_hi_q, addr_lo_q[11:3]}),
    .we_i       (1'b0),
    .be_i       (beat_mask),
    .wdata_i    ('0),
    .class_i    (cls_q),
    .tag_i      (load_tag),
    .busy_o     (stage_busy),
    .done_o     (stage_done),
    .free_o     (stage_free),
    .tag_o      (stage_tag),
    .block_i    (1'b0),
    .lane_req_valid_o,
    .lane_req_o,
    .lane_gnt_i
  );

  // ---------------------------------------------------------------------------------------------
  // Error beat
  // ---------------------------------------------------------------------------------------------

  logic err_issue;

  assign err_issue = act_q && ((kind_q == KindDecErr) || (kind_q == KindSlvErr)) && room
                  && !stage_busy;

  // ---------------------------------------------------------------------------------------------
  // Register beat: starts only with room, then one word at a time
  // ---------------------------------------------------------------------------------------------

  logic [1:0] reg_done_q;
  logic       reg_wait_q;
  logic       reg_lane_q;  // lane of the outstanding word
  logic       reg_err_q;  // a word of this beat answered err
  logic [1:0] words_left;
  logic       cur_lane;
  logic       reg_beat;
  logic       reg_started;
  logic       reg_issue;
  logic       reg_handshake;

  assign reg_started = (reg_done_q != 2'b00);
  assign reg_beat = act_q && (kind_q == KindReg) && ((room && !stage_busy) || reg_started);
  assign words_left = need & ~reg_done_q;
  assign cur_lane = !words_left[0];
  assign reg_req_valid_o = reg_beat && (words_left != 2'b00) && !reg_wait_q;
  assign reg_handshake = reg_req_valid_o && reg_req_ready_i;
  assign reg_issue       = act_q && (kind_q == KindReg) && reg_started && (words_left == 2'b00)
                        && reg_wait_q && reg_rsp_valid_i;
  assign reg_beat_end_o = reg_issue;
  assign reg_req_page_o = addr_hi_q[7:0];

  always_comb begin : proc_reg_req
    reg_req_o          = '0;
    reg_req_o.offset   = {addr_lo_q[11:3], cur_lane, 2'b00};
    reg_req_o.we       = 1'b0;
    reg_req_o.be       = cur_lane ? beat_mask[7:4] : beat_mask[3:0];
    reg_req_o.src      = dl_pkg::RegSrcBits'(Cfg.NumCores);
    reg_req_o.try_only = 1'b1;
  end

  assign beat_issue = spm_load || err_issue || reg_issue;
  assign ar_ready_o = !act_q || (beat_issue && is_last);
  assign ar_take    = ar_valid_i && ar_ready_o;

  // ---------------------------------------------------------------------------------------------
  // Held lane data and emission
  // ---------------------------------------------------------------------------------------------

  logic [1:0][31:0] hold_q;
  logic emit_q;
  logic [1:0] emit_need_q;
  logic [1:0] emit_resp_q;
  logic emit_last_q;
  logic [$bits(ar_i.id)-1:0] emit_id_q;
  logic emit_from_lane_q;  // scratchpad beat: a live lane response may carry data
  logic [1:0] beat_resp;
  r_chan_t emit_beat;

  always_comb begin : proc_beat_resp
    case (kind_q)
      KindDecErr: beat_resp = RespDec;
      KindSlvErr: beat_resp = RespSlv;
      KindReg:    beat_resp = (reg_err_q || reg_rsp_i.err) ? RespSlv : RespOkay;
      default:    beat_resp = RespOkay;
    endcase
  end

  always_ff @(posedge clk_i) begin : proc_hold
    for (int unsigned l = 0; l < 2; l++) begin
      if (lane_rsp_valid_i[l]) begin
        hold_q[l] <= lane_rsp_i[l].rdata;
      end
    end
    if (reg_rsp_valid_i && reg_wait_q) begin
      hold_q[reg_lane_q] <= reg_rsp_i.rdata;
    end
  end

  always_comb begin : proc_emit_beat
    emit_beat      = '0;
    emit_beat.id   = emit_id_q;
    emit_beat.resp = emit_resp_q;
    emit_beat.last = emit_last_q;
    for (int unsigned l = 0; l < 2; l++) begin
      if (emit_need_q[l]) begin
        emit_beat.data[32*l+:32] = (emit_from_lane_q && lane_rsp_valid_i[l])
                                 ? lane_rsp_i[l].rdata : hold_q[l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_emit_valid
    if (!rst_ni) begin
      emit_q <= 1'b0;
    end else begin
      emit_q <= stage_done || err_issue || reg_issue;
    end
  end

  // A staged beat emits from the stage's record; an error or register beat (issued only with the
  // stage empty) from the burst register.
  always_ff @(posedge clk_i) begin : proc_emit_data
    if (stage_done) begin
      emit_need_q      <= stage_tag.need;
      emit_resp_q      <= RespOkay;
      emit_last_q      <= stage_tag.last;
      emit_id_q        <= stage_tag.id;
      emit_from_lane_q <= 1'b1;
    end else if (err_issue || reg_issue) begin
      emit_need_q      <= (kind_q == KindReg) ? need : 2'b00;
      emit_resp_q      <= beat_resp;
      emit_last_q      <= is_last;
      emit_id_q        <= id_q;
      emit_from_lane_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage FIFO
  // ---------------------------------------------------------------------------------------------

  logic                 stage_ready;
  logic [UsageBits-1:0] stage_usage;

  dl_fifo_sync #(
    .data_t     (r_chan_t),
    .Depth      (StageDepth),
    .FallThrough(1'b0)
  ) u_stage (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(emit_q),
    .push_ready_o(stage_ready),
    .push_data_i (emit_beat),
    .pop_valid_o (r_valid_o),
    .pop_ready_i (r_ready_i),
    .pop_data_o  (r_o),
    .usage_o     (stage_usage)
  );

  assign room = ({1'b0, stage_usage} + {{UsageBits{1'b0}}, emit_q}) < (UsageBits + 1)'(StageDepth);
  assign stage_room = ({1'b0, stage_usage} + {{UsageBits{1'b0}}, emit_q}
                    + {{UsageBits{1'b0}}, stage_busy}) < (UsageBits + 1)'(StageDepth);

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl
    if (!rst_ni) begin
      act_q      <= 1'b0;
      reg_done_q <= '0;
      reg_wait_q <= 1'b0;
      reg_lane_q <= 1'b0;
      reg_err_q  <= 1'b0;
    end else begin
      if (ar_take) begin
        act_q <= 1'b1;
      end else if (beat_issue && is_last) begin
        act_q <= 1'b0;
      end
      if (beat_issue) begin
        reg_done_q <= 2'b00;
      end else if (reg_handshake) begin
        reg_done_q[cur_lane] <= 1'b1;
      end
      if (reg_handshake) begin
        reg_wait_q <= 1'b1;
        reg_lane_q <= cur_lane;
      end else if (reg_rsp_valid_i) begin
        reg_wait_q <= 1'b0;
      end
      if (beat_issue) begin
        reg_err_q <= 1'b0;
      end else if (reg_rsp_valid_i && reg_rsp_i.err) begin
        reg_err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_burst
    if (ar_take) begin
      id_q      <= ar_i.id;
      addr_hi_q <= ar_i.addr[WinBits-1:12];
      addr_lo_q <= ar_i.addr[11:0];
      left_q    <= ar_i.len;
      size_q    <= ar_i.size;
      kind_q    <= ar_kind;
      cls_q     <= axqos_class_map_i[ar_i.qos];
    end else if (beat_issue) begin
      addr_lo_q <= next_addr_lo;
      left_q    <= left_q - 8'd1;
    end
  end

  // The response's requester tag is this port by construction of the crossbar; the scratchpad
  // never answers err.
  logic unused_rsp_bits;
  assign unused_rsp_bits = ^{reg_rsp_i.src, lane_rsp_i[0].err, lane_rsp_i[1].err};

  // Exclusive access, cache and protection attributes, region and user bits select nothing: the
  // port has no exclusive monitor and one window.
  logic unused_ar_bits;
  assign unused_ar_bits = ^{ar_i.lock, ar_i.cache, ar_i.prot, ar_i.region, ar_i.user};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_q |-> stage_ready)
  else $error("dl_fabric_slv_rd: emitted beat without room");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reg_req_valid_o && !reg_req_ready_i |=> reg_req_valid_o && $stable(
    reg_req_o
  ))
  else $error("dl_fabric_slv_rd: register request changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_valid_i |-> reg_wait_q)
  else $error("dl_fabric_slv_rd: register response without a request");

  for (genvar l = 0; l < 2; l++) begin : gen_lane_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_rsp_valid_i[l] |-> $past(
      lane_req_valid_o[l] && lane_gnt_i[l]
    ))
    else $error("dl_fabric_slv_rd: lane response without a grant");
  end
`endif

endmodule
