// dl_fabric_mst: master side of dl_fabric. Merges the L1 refill burst source, the DMA burst
// sources, the uncached word sources of the core slots and of the debug module onto the AXI4
// master port. Word sources become single-beat AXI accesses (dl_fabric_word_src). AR and AW are
// each arbitrated by AxQOS with aging and round-robin (dl_fabric_mst_arb); each source's AxQOS
// comes from its token-bucket regulator (dl_fabric_regulator). W beats follow AW order. The
// master ID is {source kind, source index, local ID} (fabric-master document); R and B are routed
// back by ID, so responses keep the AXI order per ID. Registers (dl_fabric_mst_regs) hold the
// regulator settings and the per-class counters. All five channels cross to clk_fabric through
// dl_fabric_mst_cdc. Sources: valid/ready AXI rules; an R or B beat waits for its source's ready
// (the L1 and the word sources are always ready).
// Latency: an AR or AW is taken in the cycle it is granted; W one cycle after its AW at the
// earliest; each crossing adds about three destination cycles.
`include "dl_typedef.svh"

module dl_fabric_mst #(
  parameter dl_pkg::dl_cfg_t Cfg        = dl_pkg::DlCfgFlowOffload,
  parameter type             src_req_t  = logic,
  parameter type             src_resp_t = logic,
  parameter type             mst_req_t  = logic,
  parameter type             mst_resp_t = logic,
  parameter type             aw_chan_t  = logic,
  parameter type             w_chan_t   = logic,
  parameter type             b_chan_t   = logic,
  parameter type             ar_chan_t  = logic,
  parameter type             r_chan_t   = logic,
  parameter type             data_req_t = dl_pkg::dl_data_req_t,
  parameter type             data_rsp_t = dl_pkg::dl_data_rsp_t,
  parameter type             reg_req_t  = dl_pkg::dl_reg_req_t,
  parameter type             reg_rsp_t  = dl_pkg::dl_reg_rsp_t
) (
  // clk_core domain
  input  logic                             clk_i,
  input  logic                             rst_ni,
  // upper AXI address bits of the fabric region, for the word sources
  input  logic      [Cfg.AxiAddrBits-32:0] fabric_upper_bits_i,
  // L1 refill burst source
  input  src_req_t                         refill_req_i,
  output src_resp_t                        refill_rsp_o,
  // DMA burst sources
  input  src_req_t  [ Cfg.DmaChannels-1:0] dma_req_i,
  output src_resp_t [ Cfg.DmaChannels-1:0] dma_rsp_o,
  // uncached word sources of the core slots (valid/gnt)
  input  logic      [    Cfg.NumCores-1:0] core_req_valid_i,
  input  data_req_t [    Cfg.NumCores-1:0] core_req_i,
  output logic      [    Cfg.NumCores-1:0] core_gnt_o,
  output logic      [    Cfg.NumCores-1:0] core_rsp_valid_o,
  output data_rsp_t [    Cfg.NumCores-1:0] core_rsp_o,
  // debug module's word source
  input  logic                             dbg_req_valid_i,
  input  data_req_t                        dbg_req_i,
  output logic                             dbg_gnt_o,
  output logic                             dbg_rsp_valid_o,
  output data_rsp_t                        dbg_rsp_o,
  // register target (page PageFabric)
  input  logic                             reg_req_valid_i,
  input  reg_req_t                         reg_req_i,
  output logic                             reg_req_ready_o,
  output logic                             reg_rsp_valid_o,
  output reg_rsp_t                         reg_rsp_o,
  input  logic                             reg_rsp_ready_i,
  // AXI4 master port, clk_fabric domain
  input  logic                             clk_fabric_i,
  input  logic                             rst_fabric_ni,
  output mst_req_t                         mst_req_o,
  input  mst_resp_t                        mst_resp_i
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_fabric_mst: invalid configuration");
  end

  localparam int unsigned NumDma = Cfg.DmaChannels;
  localparam int unsigned NumCore = Cfg.NumCores;
  localparam int unsigned NumSrc = 1 + NumDma + NumCore + 1;
  localparam int unsigned SrcBits = $clog2(NumSrc);
  localparam int unsigned IdBits = Cfg.MstIdBits;
  localparam int unsigned LocBits = dl_pkg::FabSrcIdBits;
  localparam int unsigned WaitBits = 16;
  localparam int unsigned TokenBits = 16;
  // Source indices.
  localparam int unsigned SrcRefill = 0;
  localparam int unsigned SrcDma0 = 1;
  localparam int unsigned SrcCore0 = 1 + NumDma;
  localparam int unsigned SrcDebug = 1 + NumDma + NumCore;
  // Master ID: DMA 1ccsss (channel c, burst slot s), refill 010mmm (MSHR m), core slot 011kkk,
  // debug 000000.
  localparam logic [2:0] IdKindRefill = 3'b010;
  localparam logic [2:0] IdKindCore = 3'b011;

  if ((IdBits != 6) || (NumDma > 4) || (NumCore > 8)) begin : gen_id_check
    $fatal(1, "dl_fabric_mst: the master ID encoding needs 6 bits, <= 4 DMA, <= 8 cores");
  end

  typedef logic [IdBits-1:0] mst_id_t;
  typedef logic [LocBits-1:0] loc_id_t;
  typedef logic [SrcBits-1:0] src_idx_t;

  function automatic mst_id_t id_encode(int unsigned src, logic [2:0] local_id);
    if (src == SrcRefill) begin
      return {IdKindRefill, local_id};
    end else if (src < SrcCore0) begin
      return {1'b1, 2'(src - SrcDma0), local_id};
    end else if (src < SrcDebug) begin
      return {IdKindCore, 3'(src - SrcCore0)};
    end
    return '0;
  endfunction

  // Source of a master ID; valid_o low for an ID that no source uses.
  function automatic src_idx_t id_source(mst_id_t id);
    if (id[5]) begin
      return src_idx_t'(SrcDma0 + int'(id[4:3]));
    end else if (id[5:3] == IdKindRefill) begin
      return src_idx_t'(SrcRefill);
    end else if (id[5:3] == IdKindCore) begin
      return src_idx_t'(SrcCore0 + int'(id[2:0]));
    end
    return src_idx_t'(SrcDebug);
  endfunction

  function automatic logic id_known(mst_id_t id);
    if (id[5]) begin
      return int'(id[4:3]) < NumDma;
    end else if (id[5:3] == IdKindRefill) begin
      return 1'b1;
    end else if (id[5:3] == IdKindCore) begin
      return int'(id[2:0]) < NumCore;
    end
    return id == '0;
  endfunction

  function automatic logic [NumSrc-1:0][3:0] qos_in_reset();
    logic [NumSrc-1:0][3:0] qos;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      qos[i] = ((i == SrcRefill) || ((i >= SrcCore0) && (i < SrcDebug))) ? 4'd8 : 4'd4;
    end
    return qos;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sources as AXI burst sources
  // ---------------------------------------------------------------------------------------------

  src_req_t  [NumSrc-1:0] src_req;
  src_resp_t [NumSrc-1:0] src_rsp;

  assign src_req[SrcRefill] = refill_req_i;
  assign refill_rsp_o       = src_rsp[SrcRefill];

  for (genvar c = 0; c < NumDma; c++) begin : gen_dma
    assign src_req[SrcDma0+c] = dma_req_i[c];
    assign dma_rsp_o[c]       = src_rsp[SrcDma0+c];
  end

  for (genvar k = 0; k < NumCore; k++) begin : gen_core
    dl_fabric_word_src #(
      .Cfg       (Cfg),
      .data_req_t(data_req_t),
      .data_rsp_t(data_rsp_t),
      .src_req_t (src_req_t),
      .src_resp_t(src_resp_t)
    ) u_word (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fabric_upper_bits_i(fabric_upper_bits_i),
      .req_valid_i        (core_req_valid_i[k]),
      .req_i              (core_req_i[k]),
      .gnt_o              (core_gnt_o[k]),
      .rsp_valid_o        (core_rsp_valid_o[k]),
      .rsp_o              (core_rsp_o[k]),
      .axi_req_o          (src_req[SrcCore0+k]),
      .axi_rsp_i          (src_rsp[SrcCore0+k])
    );
  end

  dl_fabric_word_src #(
    .Cfg       (Cfg),
    .data_req_t(data_req_t),
    .data_rsp_t(data_rsp_t),
    .src_req_t (src_req_t),
    .src_resp_t(src_resp_t)
  ) u_debug_word (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .fabric_upper_bits_i(fabric_upper_bits_i),
    .req_valid_i        (dbg_req_valid_i),
    .req_i              (dbg_req_i),
    .gnt_o              (dbg_gnt_o),
    .rsp_valid_o        (dbg_rsp_valid_o),
    .rsp_o              (dbg_rsp_o),
    .axi_req_o          (src_req[SrcDebug]),
    .axi_rsp_i          (src_rsp[SrcDebug])
  );

  // ---------------------------------------------------------------------------------------------
  // Registers and regulators
  // ---------------------------------------------------------------------------------------------

  logic     [WaitBits-1:0]                age_limit;
  logic     [  NumSrc-1:0]                reg_enable;
  logic     [  NumSrc-1:0][         11:0] reg_rate;
  logic     [  NumSrc-1:0][          7:0] reg_bucket;
  logic     [  NumSrc-1:0][          3:0] reg_qos_in;
  logic     [  NumSrc-1:0][          3:0] reg_qos_out;
  logic     [  NumSrc-1:0][TokenBits-1:0] tokens;
  logic     [  NumSrc-1:0]                ar_req;
  logic     [  NumSrc-1:0]                aw_req;
  logic     [  NumSrc-1:0][          3:0] ar_qos;
  logic     [  NumSrc-1:0][          3:0] aw_qos;
  logic     [  NumSrc-1:0]                ar_in_profile;
  logic     [  NumSrc-1:0]                aw_in_profile;
  logic     [  NumSrc-1:0]                ar_gnt;
  logic     [  NumSrc-1:0]                aw_gnt;
  logic     [  NumSrc-1:0]                ar_take;  // accepted AR grant
  logic     [  NumSrc-1:0]                aw_take;
  src_idx_t                               ar_idx;
  src_idx_t                               aw_idx;
  logic                                   ar_any;
  logic                                   aw_any;
  logic     [WaitBits-1:0]                ar_wait;
  logic     [WaitBits-1:0]                aw_wait;
  logic     [  NumSrc-1:0][ WaitBits-1:0] ar_waits;
  logic     [  NumSrc-1:0][ WaitBits-1:0] aw_waits;

  dl_fabric_mst_regs #(
    .Cfg       (Cfg),
    .reg_req_t (reg_req_t),
    .reg_rsp_t (reg_rsp_t),
    .NumSrc    (NumSrc),
    .QosInReset(qos_in_reset()),
    .WaitBits  (WaitBits),
    .RateBits  (12),
    .BucketBits(8),
    .TokenBits (TokenBits)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reg_req_valid_i(reg_req_valid_i),
    .reg_req_i      (reg_req_i),
    .reg_req_ready_o(reg_req_ready_o),
    .reg_rsp_valid_o(reg_rsp_valid_o),
    .reg_rsp_o      (reg_rsp_o),
    .reg_rsp_ready_i(reg_rsp_ready_i),
    .age_limit_o    (age_limit),
    .reg_enable_o   (reg_enable),
    .reg_rate_o     (reg_rate),
    .reg_bucket_o   (reg_bucket),
    .reg_qos_in_o   (reg_qos_in),
    .reg_qos_out_o  (reg_qos_out),
    .tokens_i       (tokens),
    .ar_req_i       (ar_req),
    .ar_qos_i       (ar_qos),
    .ar_gnt_i       (ar_take),
    .ar_wait_i      (ar_wait),
    .aw_req_i       (aw_req),
    .aw_qos_i       (aw_qos),
    .aw_gnt_i       (aw_take),
    .aw_wait_i      (aw_wait)
  );

  for (genvar i = 0; i < NumSrc; i++) begin : gen_src
    assign ar_req[i] = src_req[i].ar_valid;
    assign aw_req[i] = src_req[i].aw_valid;

    dl_fabric_regulator #(
      .RateBits  (12),
      .BucketBits(8),
      .FracBits  (8)
    ) u_regulator (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (reg_enable[i]),
      .rate_i         (reg_rate[i]),
      .bucket_i       (reg_bucket[i]),
      .qos_in_i       (reg_qos_in[i]),
      .qos_out_i      (reg_qos_out[i]),
      .ar_len_i       (src_req[i].ar.len),
      .aw_len_i       (src_req[i].aw.len),
      .ar_qos_o       (ar_qos[i]),
      .aw_qos_o       (aw_qos[i]),
      .ar_in_profile_o(ar_in_profile[i]),
      .aw_in_profile_o(aw_in_profile[i]),
      .ar_gnt_i       (ar_take[i]),
      .aw_gnt_i       (aw_take[i]),
      .tokens_o       (tokens[i])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // AR and AW arbitration, W order
  // ---------------------------------------------------------------------------------------------

  mst_req_t                  core_req;  // merged channels, clk_core side of the crossing
  mst_resp_t                 core_resp;
  logic                      aw_ready;
  logic                      worder_ready;
  logic                      worder_valid;
  src_idx_t                  worder_head;
  logic                      w_hs;
  logic      [$clog2(9)-1:0] worder_usage;
  src_idx_t                  r_src;  // source of the R beat at the crossing's output
  src_idx_t                  b_src;
  loc_id_t                   r_local;  // its local ID
  loc_id_t                   b_local;

  dl_fabric_mst_arb #(
    .NumSrc  (NumSrc),
    .WaitBits(WaitBits)
  ) u_ar_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (ar_req),
    .in_profile_i(ar_in_profile),
    .qos_in_i    (reg_qos_in),
    .qos_out_i   (reg_qos_out),
    .age_limit_i (age_limit),
    .ready_i     (core_resp.ar_ready),
    .gnt_o       (ar_gnt),
    .gnt_idx_o   (ar_idx),
    .valid_o     (ar_any),
    .wait_o      (ar_waits),
    .gnt_wait_o  (ar_wait)
  );

  assign aw_ready = core_resp.aw_ready && worder_ready;

  dl_fabric_mst_arb #(
    .NumSrc  (NumSrc),
    .WaitBits(WaitBits)
  ) u_aw_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (aw_req),
    .in_profile_i(aw_in_profile),
    .qos_in_i    (reg_qos_in),
    .qos_out_i   (reg_qos_out),
    .age_limit_i (age_limit),
    .ready_i     (aw_ready),
    .gnt_o       (aw_gnt),
    .gnt_idx_o   (aw_idx),
    .valid_o     (aw_any),
    .wait_o      (aw_waits),
    .gnt_wait_o  (aw_wait)
  );

  assign ar_take = ar_gnt & {NumSrc{core_resp.ar_ready}};
  assign aw_take = aw_gnt & {NumSrc{aw_ready}};

  // Sources whose AW was granted, in order; the head source owns the W channel until its last
  // beat.
  dl_fifo_sync #(
    .data_t     (src_idx_t),
    .Depth      (8),
    .FallThrough(1'b0)
  ) u_worder (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(aw_any && aw_ready),
    .push_ready_o(worder_ready),
    .push_data_i (aw_idx),
    .pop_valid_o (worder_valid),
    .pop_ready_i (w_hs && src_req[worder_head].w.last),
    .pop_data_o  (worder_head),
    .usage_o     (worder_usage)
  );

  assign w_hs = worder_valid && src_req[worder_head].w_valid && core_resp.w_ready;

  // Merged requests. A channel is presented to the crossing only while it is ready, so a grant
  // that changes while the crossing is full never shows as an unstable valid. The address
  // channels are AND-OR multiplexers by the one-hot grant, which is ready before its index.
  always_comb begin : merge_requests
    core_req          = '0;
    core_req.ar_valid = ar_any && core_resp.ar_ready;
    core_req.aw_valid = aw_any && aw_ready;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (ar_gnt[i]) begin
        core_req.ar.id |= id_encode(i, src_req[i].ar.id[2:0]);
        core_req.ar.addr |= src_req[i].ar.addr;
        core_req.ar.len |= src_req[i].ar.len;
        core_req.ar.size |= src_req[i].ar.size;
        core_req.ar.burst |= src_req[i].ar.burst;
        core_req.ar.lock |= src_req[i].ar.lock;
        core_req.ar.cache |= src_req[i].ar.cache;
        core_req.ar.prot |= src_req[i].ar.prot;
        core_req.ar.qos |= ar_qos[i];
        core_req.ar.region |= src_req[i].ar.region;
        core_req.ar.user |= src_req[i].ar.user;
      end
      if (aw_gnt[i]) begin
        core_req.aw.id |= id_encode(i, src_req[i].aw.id[2:0]);
        core_req.aw.addr |= src_req[i].aw.addr;
        core_req.aw.len |= src_req[i].aw.len;
        core_req.aw.size |= src_req[i].aw.size;
        core_req.aw.burst |= src_req[i].aw.burst;
        core_req.aw.lock |= src_req[i].aw.lock;
        core_req.aw.cache |= src_req[i].aw.cache;
        core_req.aw.prot |= src_req[i].aw.prot;
        core_req.aw.qos |= aw_qos[i];
        core_req.aw.region |= src_req[i].aw.region;
        core_req.aw.user |= src_req[i].aw.user;
      end
    end
    core_req.w_valid = w_hs;
    core_req.w       = src_req[worder_head].w;
    core_req.r_ready = !id_known(core_resp.r.id) || src_req[r_src].r_ready;
    core_req.b_ready = !id_known(core_resp.b.id) || src_req[b_src].b_ready;
  end

  function automatic mst_id_t id_encode_dyn(src_idx_t src, logic [2:0] local_id);
    mst_id_t id;
    id = '0;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (src == src_idx_t'(i)) begin
        id = id_encode(i, local_id);
      end
    end
    return id;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Responses routed by ID
  // ---------------------------------------------------------------------------------------------

  assign r_src   = id_source(core_resp.r.id);
  assign b_src   = id_source(core_resp.b.id);
  assign r_local = (core_resp.r.id[5:3] == IdKindCore) ? '0 : loc_id_t'(core_resp.r.id[2:0]);
  assign b_local = (core_resp.b.id[5:3] == IdKindCore) ? '0 : loc_id_t'(core_resp.b.id[2:0]);

  always_comb begin : route_responses
    for (int unsigned i = 0; i < NumSrc; i++) begin
      src_rsp[i] = '0;
      src_rsp[i].ar_ready = ar_take[i];
      src_rsp[i].aw_ready = aw_take[i];
      src_rsp[i].w_ready = worder_valid && (worder_head == src_idx_t'(i)) && core_resp.w_ready;
      src_rsp[i].r_valid = core_resp.r_valid && id_known(core_resp.r.id) &&
        (r_src == src_idx_t'(i));
      src_rsp[i].r.id = r_local;
      src_rsp[i].r.data = core_resp.r.data;
      src_rsp[i].r.resp = core_resp.r.resp;
      src_rsp[i].r.last = core_resp.r.last;
      src_rsp[i].r.user = core_resp.r.user;
      src_rsp[i].b_valid = core_resp.b_valid && id_known(core_resp.b.id) &&
        (b_src == src_idx_t'(i));
      src_rsp[i].b.id = b_local;
      src_rsp[i].b.resp = core_resp.b.resp;
      src_rsp[i].b.user = core_resp.b.user;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Clock crossing
  // ---------------------------------------------------------------------------------------------

  dl_fabric_mst_cdc #(
    .mst_req_t (mst_req_t),
    .mst_resp_t(mst_resp_t),
    .aw_chan_t (aw_chan_t),
    .w_chan_t  (w_chan_t),
    .b_chan_t  (b_chan_t),
    .ar_chan_t (ar_chan_t),
    .r_chan_t  (r_chan_t),
    .AddrLog2  (2),
    .DataLog2  (3),
    .SyncStages(2)
  ) u_cdc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .core_req_i   (core_req),
    .core_resp_o  (core_resp),
    .clk_fabric_i (clk_fabric_i),
    .rst_fabric_ni(rst_fabric_ni),
    .mst_req_o    (mst_req_o),
    .mst_resp_i   (mst_resp_i)
  );

  // verilator lint_off UNUSED
  logic unused_waits;
  assign unused_waits = ^{ar_waits, aw_waits, ar_idx, worder_usage, r_local[3], b_local[3]};
  // verilator lint_on UNUSED

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Burst sources: INCR, at most 16 beats, never across 4 KiB, valid stable until ready.
  for (genvar i = 0; i < SrcCore0; i++) begin : gen_burst_assert
    ar_rules :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_req[i].ar_valid |-> (src_req[i].ar.len <= 8'd15) &&
      (src_req[i].ar.burst == `DL_AXI_BURST_INCR) &&
      ({1'b0, src_req[i].ar.addr[11:0]} + ((13'(src_req[i].ar.len) + 13'd1) <<
       src_req[i].ar.size) <= 13'h1000));
    aw_rules :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_req[i].aw_valid |-> (src_req[i].aw.len <= 8'd15) &&
      (src_req[i].aw.burst == `DL_AXI_BURST_INCR) &&
      ({1'b0, src_req[i].aw.addr[11:0]} + ((13'(src_req[i].aw.len) + 13'd1) <<
       src_req[i].aw.size) <= 13'h1000));
    ar_local_id_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_req[i].ar_valid |-> !src_req[i].ar.id[3]);
    aw_local_id_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_req[i].aw_valid |-> !src_req[i].aw.id[3]);
  end
  for (genvar i = 0; i < NumSrc; i++) begin : gen_src_assert
    ar_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_req[i].ar_valid && !src_rsp[i].ar_ready |=>
      src_req[i].ar_valid && $stable(
      src_req[i].ar
    ));
    aw_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_req[i].aw_valid && !src_rsp[i].aw_ready |=>
      src_req[i].aw_valid && $stable(
      src_req[i].aw
    ));
    w_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_req[i].w_valid && !src_rsp[i].w_ready |=>
      src_req[i].w_valid && $stable(
      src_req[i].w
    ));
  end
  // Every response belongs to an outstanding request of its ID: count per master ID.
  logic [2**IdBits-1:0][7:0] rd_out_q;
  logic [2**IdBits-1:0][7:0] wr_out_q;
  logic                      r_last_hs;
  logic                      b_hs;
  assign r_last_hs = core_resp.r_valid && core_req.r_ready && core_resp.r.last;
  assign b_hs      = core_resp.b_valid && core_req.b_ready;
  always_ff @(posedge clk_i or negedge rst_ni) begin : outstanding_model
    if (!rst_ni) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
    end else begin
      for (int unsigned id = 0; id < 2 ** IdBits; id++) begin
        rd_out_q[id] <= rd_out_q[id] +
                        8'(core_req.ar_valid && (core_req.ar.id == mst_id_t'(id))) -
                        8'(r_last_hs && (core_resp.r.id == mst_id_t'(id)));
        wr_out_q[id] <= wr_out_q[id] +
                        8'(core_req.aw_valid && (core_req.aw.id == mst_id_t'(id))) -
                        8'(b_hs && (core_resp.b.id == mst_id_t'(id)));
      end
    end
  end
  r_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_resp.r_valid |-> id_known(
    core_resp.r.id
  ) && (rd_out_q[core_resp.r.id] != '0));
  b_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_resp.b_valid |-> id_known(
    core_resp.b.id
  ) && (wr_out_q[core_resp.b.id] != '0));
  // R and B toward the sources: valid and payload stable until the source takes them.
  r_to_source_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_resp.r_valid && !core_req.r_ready |=> core_resp.r_valid && $stable(
    core_resp.r
  ));
  b_to_source_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_resp.b_valid && !core_req.b_ready |=> core_resp.b_valid && $stable(
    core_resp.b
  ));
  // The ID remap is one to one, so AXI's order per master ID is the order per source ID.
  r_id_roundtrip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_resp.r_valid |-> id_encode_dyn(
    r_src, r_local[2:0]
  ) == core_resp.r.id);
  b_id_roundtrip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_resp.b_valid |-> id_encode_dyn(
    b_src, b_local[2:0]
  ) == core_resp.b.id);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
