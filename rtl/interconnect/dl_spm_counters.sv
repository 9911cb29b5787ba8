// dl_spm_counters: per-class grant and wait-cycle counters of the scratchpad, a register target
// (page PageSpm). GRANTS[c] counts grants to requests of class c, WAITS[c] the cycles in which a
// port of class c requested and was not granted (one per port and cycle). 32-bit, saturating.
// Pipeline: the per-port event vectors of cycle t are registered at edge t; their per-class
// population counts are added at edge t + 1. CTRL.CLEAR (write 1) zeroes the counters and drops
// the events already registered, so after a clear written in cycle c the counters hold the
// events of cycles c and later; CTRL.FREEZE stops counting.
// Register port (dl_reg_rsp): request valid/ready, response valid/ready; one access at a time
// (ready while no response waits), response in the cycle after acceptance, src echoed. Register
// map in the interconnect document, section Registers.
module dl_spm_counters #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  parameter  type             reg_req_t = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     NumPorts  = dl_pkg::dl_spm_ports(Cfg),
  localparam int unsigned     ClsBits   = dl_pkg::ClassBits
) (
  // clock and reset
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // events of this cycle, per scratchpad port
  input  logic     [NumPorts-1:0]              gnt_i,
  input  logic     [NumPorts-1:0]              wait_i,
  input  logic     [NumPorts-1:0][ClsBits-1:0] class_i,
  // register target port
  input  logic                                 req_valid_i,
  output logic                                 req_ready_o,
  input  reg_req_t                             req_i,
  output logic                                 rsp_valid_o,
  input  logic                                 rsp_ready_i,
  output reg_rsp_t                             rsp_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_spm_counters: invalid configuration");
  end

  localparam int unsigned NumCls = Cfg.NumClasses;
  localparam int unsigned CntBits = 32;
  localparam int unsigned EvtBits = $clog2(NumPorts + 1);

  // Register offsets (byte addresses inside the page).
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffInfo = 12'h004;
  localparam logic [11:0] OffCntBase = 12'h010;  // GRANTS[c] at + 8c, WAITS[c] at + 8c + 4
  localparam logic [11:0] OffCntEnd = OffCntBase + 12'(8 * NumCls);
  localparam int unsigned CtrlClearBit = 0;
  localparam int unsigned CtrlFreeze = 1;

  localparam logic [31:0] InfoValue = {8'd0, 8'(NumCls), 8'(Cfg.NumBanks), 8'(NumPorts)};

  typedef logic [CntBits-1:0] cnt_t;

  // ---------------------------------------------------------------------------------------------
  // Register access decode
  // ---------------------------------------------------------------------------------------------

  logic        accept;
  logic [11:0] word_offset;
  logic        hit_ctrl;
  logic        hit_info;
  logic        hit_cnt;
  logic        clear;
  logic        freeze_q;

  assign word_offset = {req_i.offset[11:2], 2'b00};
  assign hit_ctrl    = (word_offset == OffCtrl);
  assign hit_info    = (word_offset == OffInfo);
  assign hit_cnt     = (word_offset >= OffCntBase) && (word_offset < OffCntEnd);
  assign clear       = accept && req_i.we && hit_ctrl && req_i.be[0] && req_i.wdata[CtrlClearBit];

  // No register blocks, and the byte offset inside a word selects nothing.
  logic unused_req_bits;
  assign unused_req_bits = ^{req_i.try_only, req_i.offset[1:0]};

  // ---------------------------------------------------------------------------------------------
  // Event pipeline and counters
  // ---------------------------------------------------------------------------------------------

  logic [NumPorts-1:0]              gnt_q;
  logic [NumPorts-1:0]              wait_q;
  logic [NumPorts-1:0][ClsBits-1:0] class_q;
  cnt_t [  NumCls-1:0]              grants_q;
  cnt_t [  NumCls-1:0]              waits_q;
  cnt_t [  NumCls-1:0]              grants_d;
  cnt_t [  NumCls-1:0]              waits_d;
  logic [  NumCls-1:0][EvtBits-1:0] grant_events;
  logic [  NumCls-1:0][EvtBits-1:0] wait_events;

  function automatic cnt_t add_sat(cnt_t value, logic [EvtBits-1:0] inc);
    logic [CntBits:0] sum;
    sum = {1'b0, value} + (CntBits + 1)'(inc);
    return sum[CntBits] ? '1 : sum[CntBits-1:0];
  endfunction

  always_comb begin : proc_events
    for (int unsigned c = 0; c < NumCls; c++) begin
      grant_events[c] = '0;
      wait_events[c]  = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (class_q[p] == ClsBits'(c)) begin
          grant_events[c] += EvtBits'(gnt_q[p]);
          wait_events[c] += EvtBits'(wait_q[p]);
        end
      end
    end
  end

  always_comb begin : proc_counters
    for (int unsigned c = 0; c < NumCls; c++) begin
      grants_d[c] = add_sat(grants_q[c], grant_events[c]);
      waits_d[c]  = add_sat(waits_q[c], wait_events[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_event_regs
    if (!rst_ni) begin
      gnt_q  <= '0;
      wait_q <= '0;
    end else begin
      gnt_q  <= freeze_q ? '0 : gnt_i;
      wait_q <= freeze_q ? '0 : wait_i;
    end
  end

  always_ff @(posedge clk_i) begin : proc_class_regs
    class_q <= class_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_counter_regs
    if (!rst_ni) begin
      grants_q <= '0;
      waits_q  <= '0;
    end else if (clear) begin
      grants_q <= '0;
      waits_q  <= '0;
    end else begin
      grants_q <= grants_d;
      waits_q  <= waits_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_freeze
    if (!rst_ni) begin
      freeze_q <= 1'b0;
    end else if (accept && req_i.we && hit_ctrl && req_i.be[0]) begin
      freeze_q <= req_i.wdata[CtrlFreeze];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------

  logic [              31:0] read_data;
  logic [$clog2(NumCls)-1:0] cnt_class;
  logic                      cnt_is_wait;
  logic [              11:0] cnt_offset;

  // Counter index: bit 2 selects WAITS, bits above it the class (only inside the range).
  assign cnt_offset  = word_offset - OffCntBase;
  assign cnt_is_wait = cnt_offset[2];
  assign cnt_class   = cnt_offset[3+:$clog2(NumCls)];

  logic unused_cnt_offset;
  assign unused_cnt_offset = ^{cnt_offset[11:3+$clog2(NumCls)], cnt_offset[1:0]};

  always_comb begin : proc_read_data
    read_data = '0;
    if (hit_ctrl) begin
      read_data[CtrlFreeze] = freeze_q;
    end else if (hit_info) begin
      read_data = InfoValue;
    end else if (hit_cnt) begin
      read_data = cnt_is_wait ? waits_q[cnt_class] : grants_q[cnt_class];
    end
  end

  dl_reg_rsp #(
    .rsp_t          (reg_rsp_t),
    .ReadyWhileTaken(1'b0)
  ) u_rsp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_we_i   (req_i.we),
    .req_src_i  (req_i.src),
    .req_ready_o(req_ready_o),
    .accept_o   (accept),
    .read_data_i(read_data),
    .read_ok_i  (hit_ctrl || hit_info || hit_cnt),
    .rsp_valid_o(rsp_valid_o),
    .rsp_ready_i(rsp_ready_i),
    .rsp_o      (rsp_o)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !accept)
  else $error("dl_spm_counters: second request accepted while a response waits");
`endif

endmodule
