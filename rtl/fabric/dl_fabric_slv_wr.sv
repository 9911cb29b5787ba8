// dl_fabric_slv_wr: write engine of the AXI slave port (clk_core side of the crossings).
// Takes one AW burst at a time (the next in the cycle the last beat issues) and, per W beat,
// writes the lanes whose byte mask (size, address, WSTRB) is not empty: scratchpad beats issue
// into a lane stage (dl_fabric_slv_lane) whose requests leave from flops (valid/gnt; a lane
// granted before its partner waits; the next beat loads as the last lane is granted), register
// bursts as register writes one word at a time, low word first, each waiting for its response;
// error bursts consume their W beats without access. The W beat is popped when its beat issues.
// Push bursts (the work-queue push page): a beat with all eight bytes is one push to dl_wq
// (valid/ready, queue addr[11:9]), issued at the handshake; a narrow beat issues at once without
// a push. dl_wq answers each push in the next cycle; an err, or a narrow beat, makes the B SLVERR.
// B: one per burst into a one-entry close stage (which folds in the response of a push burst's
// last push), the next cycle into a one-entry B register, then the B FIFO; a scratchpad burst
// completes when its last beat's lanes are granted (the bank writes at the grant), a register
// burst when its last word's response has arrived (SLVERR if any word answered err), a push
// burst when its last beat issues. Error bursts (holes, FIXED, WRAP, 4 KiB crossing) write
// nothing. Beats other than scratchpad beats wait for an empty lane stage, so effects and B
// responses keep burst order. reg_beat_end_o pulses when a register beat finishes.
module dl_fabric_slv_wr #(
  parameter  dl_pkg::dl_cfg_t        Cfg           = dl_pkg::DlCfgFlowOffload,
  parameter  type                    aw_chan_t     = logic,
  parameter  type                    w_chan_t      = logic,
  parameter  type                    b_chan_t      = logic,
  parameter  type                    spm_req_t     = dl_pkg::dl_spm_req_t,
  parameter  type                    reg_req_t     = dl_pkg::dl_reg_req_t,
  parameter  type                    reg_rsp_t     = dl_pkg::dl_reg_rsp_t,
  parameter  type                    push_t        = dl_pkg::dl_wq_push_t,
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
  input  logic                         aw_valid_i,
  input  aw_chan_t                     aw_i,
  output logic                         aw_ready_o,
  input  logic                         w_valid_i,
  input  w_chan_t                      w_i,
  output logic                         w_ready_o,
  output logic                         b_valid_o,
  output b_chan_t                      b_o,
  input  logic                         b_ready_i,
  // scratchpad lanes (valid/gnt)
  output logic     [ 1:0]              lane_req_valid_o,
  output spm_req_t [ 1:0]              lane_req_o,
  input  logic     [ 1:0]              lane_gnt_i,
  // register path (valid/ready, response valid)
  output logic                         reg_req_valid_o,
  output reg_req_t                     reg_req_o,
  output logic     [ 7:0]              reg_req_page_o,
  input  logic                         reg_req_ready_i,
  input  logic                         reg_rsp_valid_i,
  input  reg_rsp_t                     reg_rsp_i,
  output logic                         reg_beat_end_o,
  // work-queue push port (valid/ready, response the cycle after each push)
  output logic                         wq_push_valid_o,
  output push_t                        wq_push_o,
  input  logic                         wq_push_ready_i,
  input  logic                         wq_push_rsp_valid_i,
  input  logic                         wq_push_rsp_err_i
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_fabric_slv_wr: invalid configuration");
  end

  import dl_fabric_slv_pkg::*;

  localparam int unsigned WinBits = dl_pkg::SlvWindowBits;
  localparam int unsigned HiBits = WinBits - 12;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlv = 2'b10;
  localparam logic [1:0] RespDec = 2'b11;

  // ---------------------------------------------------------------------------------------------
  // Burst register
  // ---------------------------------------------------------------------------------------------

  logic                           act_q;
  logic      [$bits(aw_i.id)-1:0] id_q;
  logic      [        HiBits-1:0] addr_hi_q;  // window offset bits 23:12, constant in a burst
  logic      [              11:0] addr_lo_q;  // beat address inside the 4 KiB page
  logic      [               7:0] left_q;  // beats after the current one
  logic      [               2:0] size_q;
  slv_kind_e                      kind_q;
  logic      [       ClsBits-1:0] cls_q;
  logic                           reg_err_q;  // a register word of this burst answered err
  slv_kind_e                      aw_kind;
  logic                           aw_take;

  dl_fabric_slv_decode #(
    .Cfg          (Cfg),
    .PagePresent  (PagePresent),
    .WqPushPresent(WqPushPresent)
  ) u_decode (
    .addr_i (aw_i.addr),
    .burst_i(aw_i.burst),
    .size_i (aw_i.size),
    .len_i  (aw_i.len),
    .write_i(1'b1),
    .kind_o (aw_kind)
  );

  // ---------------------------------------------------------------------------------------------
  // Beat
  // ---------------------------------------------------------------------------------------------

  logic [ 7:0] beat_mask;
  logic [ 7:0] wr_mask;
  logic [11:0] next_addr_lo;
  logic [ 1:0] need;
  logic        is_last;
  logic        beat_issue;
  logic        b_free;
  logic        close_free;  // the close stage can take a completed burst this cycle
  logic        close_valid_q;  // the close stage holds a completed burst
  logic        b_valid_q;  // the B register holds a response

  dl_fabric_slv_beat u_beat (
    .addr_i     (addr_lo_q),
    .size_i     (size_q),
    .mask_o     (beat_mask),
    .next_addr_o(next_addr_lo)
  );

  assign wr_mask = beat_mask & w_i.strb;
  assign need    = {|wr_mask[7:4], |wr_mask[3:0]};
  assign is_last = (left_q == 8'd0);
  assign b_free  = !b_valid_o || b_ready_i;

  // Scratchpad beat: loaded into the lane stage (dl_fabric_slv_lane), whose lane requests leave
  // from flops (the bank arbiter grants them in the same cycle); the stage takes the next beat in
  // the cycle its last lane is granted, so beats follow at one per cycle. A beat without a needed
  // lane (WSTRB 0) loads nothing and issues at once, with the stage empty.
  typedef struct packed {
    logic                      last;  // the staged beat is its burst's last: its grant closes it
    logic [$bits(aw_i.id)-1:0] id;
  } stage_tag_t;

  stage_tag_t load_tag;
  stage_tag_t stage_tag;
  logic       stage_busy;
  logic       stage_done;  // the staged beat's last lanes are granted in this cycle
  logic       stage_free;
  logic       stage_close;  // a burst completes at its last beat's grant
  logic       stage_block;  // the last beat waits until the close stage is sure to be free
  logic       spm_beat;
  logic       spm_load;
  logic       spm_issue;

  assign stage_close = stage_done && stage_tag.last;
  // From flops only: with the close stage or the B register empty, the close stage can take the
  // completed burst in its grant cycle (the B register drains it, or it is empty).
  assign stage_block = stage_tag.last && close_valid_q && b_valid_q;

  assign spm_beat = act_q && (kind_q == KindSpm) && w_valid_i;
  assign spm_load = spm_beat && (need != 2'b00) && stage_free;
  assign spm_issue = spm_load
                  || (spm_beat && (need == 2'b00) && !stage_busy && (!is_last || close_free));
  assign load_tag.last = is_last;
  assign load_tag.id = id_q;

  dl_fabric_slv_lane #(
    .spm_req_t(spm_req_t),
    .tag_t    (stage_tag_t)
  ) u_lane (
    .clk_i,
    .rst_ni,
    .load_i     (spm_load),
    .need_i     (need),
    .beat_addr_i({addr_hi_q, addr_lo_q[11:3]}),
    .we_i       (1'b1),
    .be_i       (wr_mask),
    .wdata_i    (w_i.data),
    .class_i    (cls_q),
    .tag_i      (load_tag),
    .busy_o     (stage_busy),
    .done_o     (stage_done),
    .free_o     (stage_free),
    .tag_o      (stage_tag),
    .block_i    (stage_block),
    .lane_req_valid_o,
    .lane_req_o,
    .lane_gnt_i
  );

  // Error beat: no access.
  logic err_issue;

  assign err_issue = act_q && ((kind_q == KindDecErr) || (kind_q == KindSlvErr)) && w_valid_i
                  && !stage_busy && (!is_last || close_free);

  // Register beat: one word at a time, each waiting for its response.
  logic [1:0] reg_done_q;
  logic       reg_wait_q;
  logic [1:0] words_left;
  logic       cur_lane;
  logic       reg_beat;
  logic       reg_issue;
  logic       reg_handshake;

  assign reg_beat = act_q && (kind_q == KindReg) && w_valid_i && !stage_busy;
  assign words_left = need & ~reg_done_q;
  assign cur_lane = !words_left[0];
  assign reg_req_valid_o = reg_beat && (words_left != 2'b00) && !reg_wait_q;
  assign reg_handshake = reg_req_valid_o && reg_req_ready_i;
  assign reg_issue       = reg_beat && (words_left == 2'b00) && (!reg_wait_q || reg_rsp_valid_i)
                        && (!is_last || close_free);
  assign reg_beat_end_o = reg_issue;
  assign reg_req_page_o = addr_hi_q[7:0];

  always_comb begin : proc_reg_req
    reg_req_o          = '0;
    reg_req_o.offset   = {addr_lo_q[11:3], cur_lane, 2'b00};
    reg_req_o.we       = 1'b1;
    reg_req_o.be       = cur_lane ? wr_mask[7:4] : wr_mask[3:0];
    reg_req_o.wdata    = cur_lane ? w_i.data[63:32] : w_i.data[31:0];
    reg_req_o.src      = dl_pkg::RegSrcBits'(Cfg.NumCores);
    reg_req_o.try_only = 1'b1;
  end

  // Push beat: a full beat is one push, issued at the push handshake; a narrow one issues at
  // once without a push (an error of the burst).
  logic push_beat;
  logic push_full;
  logic push_issue;
  logic push_narrow;

  assign push_beat       = act_q && (kind_q == KindPush) && w_valid_i && !stage_busy
                        && (!is_last || close_free);
  assign push_full = (wr_mask == 8'hFF);
  assign wq_push_valid_o = push_beat && push_full;
  assign push_issue = push_beat && (!push_full || wq_push_ready_i);
  assign push_narrow = push_beat && !push_full;

  always_comb begin : proc_push
    wq_push_o           = '0;
    wq_push_o.queue_idx = addr_lo_q[11:9];
    wq_push_o.data      = w_i.data;
  end

  // The push response of cycle t belongs to the beat issued in t - 1: to the close stage if that
  // was the burst's last beat, else to the burst still running.
  logic close_push_q;  // the close stage waits for its last push's response (this cycle)
  logic push_rsp_err_burst;

  assign push_rsp_err_burst = wq_push_rsp_valid_i && wq_push_rsp_err_i && !close_push_q;

  assign beat_issue = spm_issue || err_issue || reg_issue || push_issue;
  assign w_ready_o  = beat_issue;
  assign aw_ready_o = !act_q || (beat_issue && is_last);
  assign aw_take    = aw_valid_i && aw_ready_o;

  // ---------------------------------------------------------------------------------------------
  // B response
  // ---------------------------------------------------------------------------------------------

  logic    [               1:0] burst_resp;
  logic    [$bits(aw_i.id)-1:0] close_id_q;
  logic    [               1:0] close_resp_q;
  logic    [               1:0] close_resp;  // with the last push's response folded in
  logic                         burst_close;
  logic                         b_load;
  b_chan_t                      b_q;

  always_comb begin : proc_burst_resp
    case (kind_q)
      KindDecErr: burst_resp = RespDec;
      KindSlvErr: burst_resp = RespSlv;
      KindReg: burst_resp = (reg_err_q || (reg_rsp_valid_i && reg_rsp_i.err)) ? RespSlv : RespOkay;
      KindPush: burst_resp = (reg_err_q || push_narrow || push_rsp_err_burst) ? RespSlv : RespOkay;
      default: burst_resp = RespOkay;
    endcase
  end

  // A burst closes when its last beat issues, or, for a scratchpad beat that needs a lane, when
  // that beat's lanes are granted; the other beats issue only with the lane stage empty, so the
  // two never coincide.
  logic                      direct_close;
  logic [$bits(aw_i.id)-1:0] burst_id;

  assign direct_close = beat_issue && is_last && !spm_load;
  assign burst_close  = direct_close || stage_close;
  assign burst_id     = stage_close ? stage_tag.id : id_q;
  assign close_resp   = (close_push_q && wq_push_rsp_err_i) ? RespSlv : close_resp_q;
  assign b_load       = close_valid_q && b_free;
  assign close_free   = !close_valid_q || b_free;

  // Close stage: a completed burst waits here one cycle at least, so that the response of its
  // last push (one cycle after the beat) is in its B.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_close_valid
    if (!rst_ni) begin
      close_valid_q <= 1'b0;
      close_push_q  <= 1'b0;
    end else begin
      if (burst_close) begin
        close_valid_q <= 1'b1;
      end else if (b_load) begin
        close_valid_q <= 1'b0;
      end
      close_push_q <= direct_close && push_issue && push_full;
    end
  end

  always_ff @(posedge clk_i) begin : proc_close_data
    if (burst_close) begin
      close_id_q   <= burst_id;
      close_resp_q <= stage_close ? RespOkay : burst_resp;
    end else if (close_valid_q) begin
      close_resp_q <= close_resp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_b_valid
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
    end else if (b_ready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_b_data
    if (b_load) begin
      b_q      <= '0;
      b_q.id   <= close_id_q;
      b_q.resp <= close_resp;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_o       = b_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl
    if (!rst_ni) begin
      act_q      <= 1'b0;
      reg_done_q <= '0;
      reg_wait_q <= 1'b0;
      reg_err_q  <= 1'b0;
    end else begin
      if (aw_take) begin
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
      end else if (reg_rsp_valid_i) begin
        reg_wait_q <= 1'b0;
      end
      if (aw_take) begin
        reg_err_q <= 1'b0;
      end else if ((reg_rsp_valid_i && reg_rsp_i.err) || push_narrow || push_rsp_err_burst) begin
        reg_err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_burst
    if (aw_take) begin
      id_q      <= aw_i.id;
      addr_hi_q <= aw_i.addr[WinBits-1:12];
      addr_lo_q <= aw_i.addr[11:0];
      left_q    <= aw_i.len;
      size_q    <= aw_i.size;
      kind_q    <= aw_kind;
      cls_q     <= axqos_class_map_i[aw_i.qos];
    end else if (beat_issue) begin
      addr_lo_q <= next_addr_lo;
      left_q    <= left_q - 8'd1;
    end
  end

  // The response's requester tag is this port by construction of the crossbar, and the data of
  // a write's response carries nothing.
  logic unused_rsp_bits;
  assign unused_rsp_bits = ^{reg_rsp_i.src, reg_rsp_i.rdata, w_i.last};

  // Exclusive access, cache and protection attributes, region and user bits select nothing: the
  // port has no exclusive monitor and one window.
  logic unused_aw_bits;
  assign unused_aw_bits = ^{w_i.user, aw_i.lock, aw_i.cache, aw_i.prot, aw_i.region, aw_i.user};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_ready_o |-> w_valid_i)
  else $error("dl_fabric_slv_wr: W popped without a beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni) w_ready_o |-> (w_i.last == is_last))
  else $error("dl_fabric_slv_wr: WLAST does not match AWLEN");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reg_req_valid_o && !reg_req_ready_i |=> reg_req_valid_o && $stable(
    reg_req_o
  ))
  else $error("dl_fabric_slv_wr: register request changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_valid_i |-> reg_wait_q)
  else $error("dl_fabric_slv_wr: register response without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_o && !b_ready_i |=> b_valid_o && $stable(
    b_o
  ))
  else $error("dl_fabric_slv_wr: B changed before it was taken");

  // dl_wq answers every push exactly one cycle after it (the close stage relies on it).
  assert property (@(posedge clk_i) disable iff (!rst_ni) wq_push_rsp_valid_i == $past(
    wq_push_valid_o && wq_push_ready_i
  ))
  else $error("dl_fabric_slv_wr: push response not one cycle after its push");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_rsp_err_burst |-> act_q)
  else $error("dl_fabric_slv_wr: push response without a running burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_close |-> close_free)
  else $error("dl_fabric_slv_wr: burst completed into a full close stage");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(direct_close && stage_close))
  else $error("dl_fabric_slv_wr: two bursts closed in one cycle");

  if (!WqPushPresent) begin : gen_no_push
    assert property (@(posedge clk_i) disable iff (!rst_ni) !wq_push_valid_o)
    else $error("dl_fabric_slv_wr: push without a push page");
  end
`endif

endmodule
