// dl_data_router: steers the data requests of one core slot by dl_pkg::dl_decode_region to the
// scratchpad port, the register bus or the fabric word source, and returns the responses to the
// core in request order.
// Scratchpad: valid/gnt/cancel pass through combinationally (no added latency), with the slot's
// QoS class; the response arrives the cycle after the grant. Holes and AMO/LR/SC outside the
// scratchpad are granted and answered err in the next cycle, reaching no target.
// Register bus and fabric: granted at once, registered with the cancel of the grant cycle, and
// sent one cycle later only if not cancelled (a cancelled one is answered locally then); the
// router grants nothing until the response has passed to the core (these accesses issue alone).
// Register bus: request valid/ready with the page index beside it, response valid. Fabric word
// source: valid/gnt, response valid; responses no earlier than the cycle after the handshake.
module dl_data_router #(
  parameter  dl_pkg::dl_cfg_t Cfg         = dl_pkg::DlCfgFlowOffload,
  parameter  int unsigned     SlotIdx     = 0,
  parameter  type             data_req_t  = dl_pkg::dl_data_req_t,
  parameter  type             data_rsp_t  = dl_pkg::dl_data_rsp_t,
  parameter  type             spm_req_t   = dl_pkg::dl_spm_req_t,
  parameter  type             spm_rsp_t   = dl_pkg::dl_spm_rsp_t,
  parameter  type             reg_req_t   = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t   = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     PageIdxBits = $bits(dl_pkg::dl_page_e)
) (
  // clock and reset
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // core data port
  input  logic                              core_req_valid_i,
  input  data_req_t                         core_req_i,
  output logic                              core_gnt_o,
  input  logic                              core_cancel_i,
  output logic                              core_rsp_valid_o,
  output data_rsp_t                         core_rsp_o,
  // QoS class of the slot (cluster control)
  input  logic      [dl_pkg::ClassBits-1:0] qos_class_i,
  // scratchpad port
  output logic                              spm_req_valid_o,
  output spm_req_t                          spm_req_o,
  input  logic                              spm_gnt_i,
  output logic                              spm_cancel_o,
  input  logic                              spm_rsp_valid_i,
  input  spm_rsp_t                          spm_rsp_i,
  // register-bus requester port
  output logic                              reg_req_valid_o,
  output reg_req_t                          reg_req_o,
  output logic      [      PageIdxBits-1:0] reg_req_page_o,
  input  logic                              reg_req_ready_i,
  input  logic                              reg_rsp_valid_i,
  input  reg_rsp_t                          reg_rsp_i,
  // fabric word-source port
  output logic                              fab_req_valid_o,
  output data_req_t                         fab_req_o,
  input  logic                              fab_gnt_i,
  input  logic                              fab_rsp_valid_i,
  input  data_rsp_t                         fab_rsp_i
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_data_router: invalid configuration");
  end
  if (SlotIdx >= Cfg.NumCores) begin : gen_slot_check
    $fatal(1, "dl_data_router: SlotIdx must name a core slot");
  end

  // The scratchpad is a power-of-two range aligned to its size (dl_cfg_valid checks the bank
  // geometry, SpmBase is aligned to the largest scratchpad), and so is the peripheral range, so
  // each decode is an equality of the address bits above its range; the fabric is bit 31.
  localparam int unsigned SpmBytes = dl_pkg::dl_spm_bytes(Cfg);
  localparam int unsigned SpmOffsetBits = $clog2(SpmBytes);
  localparam logic [31:0] PeriphBytes = dl_pkg::PeriphEnd - dl_pkg::PeriphBase + 1;
  localparam int unsigned PeriphOffsetBits = $clog2(PeriphBytes);

  if (!dl_pkg::dl_is_pow2(SpmBytes) || ((dl_pkg::SpmBase % SpmBytes) != 0)) begin : gen_spm_check
    $fatal(1, "dl_data_router: the scratchpad must be a power-of-two range aligned to its size");
  end
  localparam bit PeriphPow2 = dl_pkg::dl_is_pow2(PeriphBytes);
  localparam bit PeriphAligned = PeriphPow2 && ((dl_pkg::PeriphBase % PeriphBytes) == 0);
  localparam bit FabricAtBit31 = !dl_pkg::PeriphBase[31] && (dl_pkg::FabricBase == 32'h8000_0000);

  if (!PeriphAligned || !FabricAtBit31) begin : gen_map_check
    $fatal(1, "dl_data_router: peripheral range not aligned to its size, or fabric not at bit 31");
  end

  typedef enum logic [1:0] {
    StIdle  = 2'd0,  // accepting requests
    StIssue = 2'd1,  // registered register-bus or fabric access waits for its target
    StWait  = 2'd2   // its response is outstanding
  } state_e;

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------

  logic   in_spm;
  logic   in_periph;
  logic   in_fabric;
  logic   is_atomic;
  logic   illegal;
  logic   to_target;  // register bus or fabric
  state_e state_q;
  state_e state_d;
  logic   idle;
  logic   idle_q;

  // The decodes are equalities of the address bits above each range (asserted to agree with
  // dl_pkg::dl_decode_region).
  assign in_spm = (core_req_i.addr[31:SpmOffsetBits] == dl_pkg::SpmBase[31:SpmOffsetBits]);
  assign in_periph = (core_req_i.addr[31:PeriphOffsetBits]
                      == dl_pkg::PeriphBase[31:PeriphOffsetBits]);
  assign in_fabric = core_req_i.addr[31];
  assign is_atomic = (core_req_i.amo != dl_pkg::AmoNone);
  assign to_target = (in_periph || in_fabric) && !is_atomic;
  // idle_q is the registered decode of StIdle (a single flop on the request valid's path).
  assign idle = idle_q;

  // ---------------------------------------------------------------------------------------------
  // Scratchpad pass-through
  // ---------------------------------------------------------------------------------------------

  always_comb begin : proc_spm_req
    spm_req_o           = '0;
    spm_req_o.req       = core_req_i;
    spm_req_o.qos_class = qos_class_i;
  end

  // The valid's decode in a module of its own (dl_spm_range_gate, kept apart in synthesis): it
  // computes in_spm again, and nothing else loads its gates.
  dl_spm_range_gate #(
    .Cfg(Cfg)
  ) u_spm_gate (
    .valid_i (core_req_valid_i),
    .enable_i(idle),
    .addr_i  (core_req_i.addr[31:SpmOffsetBits]),
    .valid_o (spm_req_valid_o)
  );

  assign spm_cancel_o = core_cancel_i;

  logic accept_other;  // an access outside the scratchpad, granted here
  logic accept_illegal;
  logic accept_target;

  // A hole (no region) or an AMO, LR or SC outside the scratchpad is illegal.
  assign accept_other   = idle && core_req_valid_i && !in_spm;
  assign illegal        = !to_target;
  assign accept_illegal = accept_other && illegal;
  assign accept_target  = accept_other && to_target;
  // The scratchpad grants only a presented request (asserted below and in dl_spm), so its grant
  // passes with one OR: the region decode stays off the grant's path.
  assign core_gnt_o     = spm_gnt_i || accept_other;

  // ---------------------------------------------------------------------------------------------
  // Registered register-bus and fabric access
  // ---------------------------------------------------------------------------------------------

  data_req_t held_req_q;
  logic      held_periph_q;  // 1: register bus, 0: fabric
  logic      held_cancel_q;
  logic      err_rsp_q;  // answer an illegal access in this cycle
  logic      target_taken;
  logic      target_rsp;

  assign target_taken = held_periph_q ? reg_req_ready_i : fab_gnt_i;
  assign target_rsp   = held_periph_q ? reg_rsp_valid_i : fab_rsp_valid_i;

  always_comb begin : proc_state_next
    state_d = state_q;
    case (state_q)
      StIdle: begin
        if (accept_target) begin
          state_d = StIssue;
        end
      end
      StIssue: begin
        if (held_cancel_q) begin
          state_d = StIdle;
        end else if (target_taken) begin
          state_d = StWait;
        end
      end
      StWait: begin
        if (target_rsp) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      state_q   <= StIdle;
      idle_q    <= 1'b1;
      err_rsp_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      idle_q    <= (state_d == StIdle);
      err_rsp_q <= accept_illegal;
    end
  end

  // The held access is loaded in every Idle cycle and kept outside Idle: the state leaves Idle
  // only by accept_target, so the registers then hold that access. Their enable is the idle
  // flop alone, so that neither the request valid nor a decode drives the enables of the whole
  // request (a load that slows the scratchpad request valid).
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_held_ctrl
    if (!rst_ni) begin
      held_periph_q <= 1'b0;
      held_cancel_q <= 1'b0;
    end else if (idle_q) begin
      held_periph_q <= in_periph;
      held_cancel_q <= core_cancel_i;
    end
  end

  always_ff @(posedge clk_i) begin : proc_held_req
    if (idle_q) begin
      held_req_q <= core_req_i;
    end
  end

  logic issue;

  assign issue           = (state_q == StIssue) && !held_cancel_q;
  assign reg_req_valid_o = issue && held_periph_q;
  assign fab_req_valid_o = issue && !held_periph_q;
  assign fab_req_o       = held_req_q;
  assign reg_req_page_o  = held_req_q.addr[dl_pkg::PageBits+:PageIdxBits];

  always_comb begin : proc_reg_req
    reg_req_o          = '0;
    reg_req_o.offset   = held_req_q.addr[dl_pkg::PageBits-1:0];
    reg_req_o.we       = held_req_q.we;
    reg_req_o.be       = held_req_q.be;
    reg_req_o.wdata    = held_req_q.wdata;
    reg_req_o.src      = dl_pkg::RegSrcBits'(SlotIdx);
    reg_req_o.try_only = 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Responses to the core
  // ---------------------------------------------------------------------------------------------

  logic local_rsp;  // cancelled register-bus or fabric access, answered here
  logic routed_rsp;  // target response passed through

  assign local_rsp = (state_q == StIssue) && held_cancel_q;
  assign routed_rsp = (state_q == StWait) && target_rsp;

  assign core_rsp_valid_o = spm_rsp_valid_i || err_rsp_q || local_rsp || routed_rsp;

  always_comb begin : proc_core_rsp
    core_rsp_o = '0;
    if (spm_rsp_valid_i) begin
      core_rsp_o.rdata = spm_rsp_i.rdata;
      core_rsp_o.err   = spm_rsp_i.err;
    end else if (err_rsp_q) begin
      core_rsp_o.err = 1'b1;
    end else if (routed_rsp && held_periph_q) begin
      core_rsp_o.rdata = reg_rsp_i.rdata;
      core_rsp_o.err   = reg_rsp_i.err;
    end else if (routed_rsp) begin
      core_rsp_o = fab_rsp_i;
    end
  end

  // The register response's requester tag is this slot by construction of the crossbar.
  logic unused_rsp_src;
  assign unused_rsp_src = ^reg_rsp_i.src;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_q == (state_q == StIdle))
  else $error("dl_data_router: idle flop differs from the state");

  assert property (@(posedge clk_i) disable iff (!rst_ni) spm_gnt_i |-> spm_req_valid_o)
  else $error("dl_data_router: scratchpad grant without a request");

  // The decodes agree with the address map.
  dl_pkg::dl_region_e region;
  assign region = dl_pkg::dl_decode_region(Cfg, core_req_i.addr);

  assert property (@(posedge clk_i) disable iff (!rst_ni) core_req_valid_i |->
                   (in_spm == (region == dl_pkg::RegionSpm))
                   && (in_periph == (region == dl_pkg::RegionPeriph))
                   && (in_fabric == (region == dl_pkg::RegionFabric)))
  else $error("dl_data_router: region decode differs from the address map");

  assert property (@(posedge clk_i) disable iff (!rst_ni) core_req_valid_i && !in_spm |->
                   illegal == ((region == dl_pkg::RegionHole) || is_atomic))
  else $error("dl_data_router: illegal decode differs from the address map");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    {spm_rsp_valid_i, err_rsp_q, local_rsp, routed_rsp}
  ))
  else $error("dl_data_router: two responses in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle |-> !core_gnt_o)
  else $error("dl_data_router: grant while an access is outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reg_req_valid_o && !reg_req_ready_i |=> reg_req_valid_o && $stable(
    reg_req_o
  ) && $stable(
    reg_req_page_o
  ))
  else $error("dl_data_router: register request changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fab_req_valid_o && !fab_gnt_i |=> fab_req_valid_o && $stable(
    fab_req_o
  ))
  else $error("dl_data_router: fabric request changed before it was granted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q != StWait) |-> !(reg_rsp_valid_i || fab_rsp_valid_i))
  else $error("dl_data_router: target response without an outstanding access");

  assert property (@(posedge clk_i) disable iff (!rst_ni) spm_rsp_valid_i |-> $past(
    spm_req_valid_o && spm_gnt_i
  ))
  else $error("dl_data_router: scratchpad response without a grant");
`endif

endmodule
