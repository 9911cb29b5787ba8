// dl_spm: the banked scratchpad. Request crossbar from dl_spm_ports(Cfg) ports (core slots, DMA
// word ports, slave lanes) to NumBanks word-interleaved banks (bank = word address mod NumBanks),
// one dl_spm_arb and one dl_spm_bank per bank, LR/SC reservations per logical core (kept here,
// centrally), per-port wait counters for aging, and the counter page (dl_spm_counters).
// Ports: valid/gnt with a combinational grant in the request cycle; cancel_i late in the grant
// cycle gates writes and reservation updates of that access; rsp_valid_o and rsp_o exactly one
// cycle after the grant for every access (RMW included), so responses are in order per port.
// Timing: requests come from registers; bank select, arbitration and the crossbar fit in the
// grant cycle and the RAM samples at its end; read data is routed back in the next cycle by
// the registered grant. The request-to-grant path holds no adder, no compare of request fields
// and no cancel: per port a one-hot bank select and the category decode, the banks' parallel
// searches and category gates (their orders precomputed from registers), and per port an OR
// of its grants over the banks. The aged flags are registered (so they lag a change of
// aging_threshold_i by one cycle), the class weights too (a change is seen a cycle later); the
// crossbar takes the index of the granted port, not the one-hot grant, to keep its load off
// gnt_o. The arbiters and the port grants' OR are kept apart in synthesis (keep_hierarchy).
// Counter page: register target, request valid/ready, response valid/ready.
module dl_spm #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  parameter  type             spm_req_t = dl_pkg::dl_spm_req_t,
  parameter  type             spm_rsp_t = dl_pkg::dl_spm_rsp_t,
  parameter  type             reg_req_t = dl_pkg::dl_reg_req_t,
  parameter  type             reg_rsp_t = dl_pkg::dl_reg_rsp_t,
  localparam int unsigned     NumPorts  = dl_pkg::dl_spm_ports(Cfg)
) (
  // clock and reset
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  // requester ports: core slots, DMA word ports, slave lanes 0 and 1
  input  logic     [          NumPorts-1:0]      req_valid_i,
  input  spm_req_t [          NumPorts-1:0]      req_i,
  output logic     [          NumPorts-1:0]      gnt_o,
  input  logic     [          NumPorts-1:0]      cancel_i,
  output logic     [          NumPorts-1:0]      rsp_valid_o,
  output spm_rsp_t [          NumPorts-1:0]      rsp_o,
  // reservation clear per logical core (recovery, mode change)
  input  logic     [      Cfg.NumCores-1:0]      resv_clear_i,
  // arbiter configuration (cluster control)
  input  logic     [dl_pkg::MaxClasses-1:0][7:0] class_weight_i,
  input  logic     [                   7:0]      urgent_limit_i,
  input  logic     [                   7:0]      aging_threshold_i,
  // counter page: register target
  input  logic                                   reg_req_valid_i,
  output logic                                   reg_req_ready_o,
  input  reg_req_t                               reg_req_i,
  output logic                                   reg_rsp_valid_o,
  input  logic                                   reg_rsp_ready_i,
  output reg_rsp_t                               reg_rsp_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_spm: invalid configuration");
  end

  import dl_pkg::AmoNone;
  import dl_pkg::AmoLr;
  import dl_pkg::AmoSc;
  import dl_pkg::AmoSwap;
  import dl_pkg::AmoMaxu;

  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned RowBits = $clog2(Cfg.BankWords);
  localparam int unsigned WordBits = BankBits + RowBits;  // word index in the scratchpad
  localparam int unsigned ClsBits = dl_pkg::ClassBits;
  localparam int unsigned MaxClass = Cfg.NumClasses - 1;
  localparam int unsigned PortIdxBits = $clog2(NumPorts);

  typedef logic [NumPorts-1:0] port_vec_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [RowBits-1:0] row_t;

  // A class above the configured ones counts as the highest configured class.
  function automatic logic [ClsBits-1:0] limit_class(logic [ClsBits-1:0] qos_class);
    logic [ClsBits:0] wide;
    wide = {1'b0, qos_class};
    return (wide > (ClsBits + 1)'(MaxClass)) ? ClsBits'(MaxClass) : qos_class;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-port decode (wires and small logic on registered requests)
  // ---------------------------------------------------------------------------------------------

  word_t     [NumPorts-1:0]               port_word;
  logic      [NumPorts-1:0][BankBits-1:0] port_bank;
  logic      [NumPorts-1:0][ ClsBits-1:0] port_class;
  port_vec_t                              port_rmw;
  port_vec_t                              port_write;  // full-word store or successful SC
  port_vec_t                              port_sc;
  port_vec_t                              port_lr;
  port_vec_t                              port_sc_ok;
  port_vec_t                              port_aged;  // registered aged flags
  port_vec_t                              port_gnt;  // gnt_o, the copy for internal uses

  always_comb begin : proc_port_decode
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_word[p] = req_i[p].req.addr[2+:WordBits];
      port_bank[p] = port_word[p][BankBits-1:0];
      port_class[p] = limit_class(req_i[p].qos_class);
      port_rmw[p]   = ((req_i[p].req.amo >= AmoSwap) && (req_i[p].req.amo <= AmoMaxu))
                   || (req_i[p].req.we && (req_i[p].req.amo == AmoNone)
                       && (req_i[p].req.be != 4'hF));
      port_sc[p] = (req_i[p].req.amo == AmoSc);
      port_lr[p] = (req_i[p].req.amo == AmoLr);
      port_write[p] = port_sc[p] ? port_sc_ok[p]
                                 : (req_i[p].req.we && (req_i[p].req.amo == AmoNone)
                                    && (req_i[p].req.be == 4'hF));
    end
  end

  // Bank select, predecoded: the low and the high half of the bank bits each decoded into a
  // one-hot group (the low one with the request valid), so that each address bit drives a few
  // gates and each bank's request is one AND of two group lines. The group lines are kept
  // nets: the mapper, which sees no port budget, would otherwise rebuild the decode for area
  // behind the address bits' fanout (the decode and its buffers were about 190 ps of the
  // request-to-grant path).
  localparam int unsigned LoBits = BankBits - BankBits / 2;
  localparam int unsigned HiBits = BankBits / 2;
  localparam int unsigned NumLo = 1 << LoBits;
  localparam int unsigned NumHi = 1 << HiBits;

  (* keep *)logic [NumPorts-1:0][NumLo-1:0] lo_hit;  // low bank bits of the port equal i
  (* keep *)logic [NumPorts-1:0][NumLo-1:0] lo_req;  // and the port requests
  (* keep *)logic [NumPorts-1:0][NumHi-1:0] hi_hit;  // high bank bits equal j

  always_comb begin : proc_bank_predecode
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned i = 0; i < NumLo; i++) begin
        lo_hit[p][i] = (port_bank[p][LoBits-1:0] == LoBits'(i));
        lo_req[p][i] = req_valid_i[p] && lo_hit[p][i];
      end
      for (int unsigned j = 0; j < NumHi; j++) begin
        hi_hit[p][j] = (HiBits == 0) || (port_bank[p] >> LoBits) == BankBits'(j);
      end
    end
  end

  // Only bits inside the scratchpad select a word; the requester has decoded the region.
  logic unused_addr_bits;
  always_comb begin : proc_unused_addr
    unused_addr_bits = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      unused_addr_bits ^= ^req_i[p].req.addr[31:2+WordBits] ^ ^req_i[p].req.addr[1:0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reservations, one per logical core (core port c)
  // ---------------------------------------------------------------------------------------------

  logic  [NumCores-1:0] resv_valid_q;
  word_t [NumCores-1:0] resv_word_q;
  logic  [NumCores-1:0] resv_valid_d;
  logic  [NumCores-1:0] resv_hit;  // cleared by a write event of the previous cycle
  logic  [NumCores-1:0] resv_eff;  // valid as seen by an SC in this cycle
  logic  [NumBanks-1:0] bank_wr_valid;
  row_t  [NumBanks-1:0] bank_wr_row;
  logic  [NumBanks-1:0] bank_access;  // the bank's RAM is accessed (granted or RMW write cycle)
  logic  [NumBanks-1:0] wr_event_q;
  row_t  [NumBanks-1:0] wr_row_q;

  always_comb begin : proc_resv_hit
    for (int unsigned c = 0; c < NumCores; c++) begin
      resv_hit[c] = 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        resv_hit[c] |= wr_event_q[b] && (resv_word_q[c][BankBits-1:0] == BankBits'(b))
                       && (resv_word_q[c][WordBits-1:BankBits] == wr_row_q[b]);
      end
      resv_eff[c] = resv_valid_q[c] && !resv_hit[c] && !resv_clear_i[c];
    end
  end

  always_comb begin : proc_sc_ok
    port_sc_ok = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      port_sc_ok[c] = resv_eff[c] && (resv_word_q[c] == port_word[c]);
    end
  end

  logic [NumCores-1:0] resv_set;  // LR of the core granted, not cancelled
  logic [NumCores-1:0] resv_sc_done;  // SC of the core granted, not cancelled

  always_comb begin : proc_resv_next
    for (int unsigned c = 0; c < NumCores; c++) begin
      resv_set[c]     = port_gnt[c] && !cancel_i[c] && port_lr[c] && !resv_clear_i[c];
      resv_sc_done[c] = port_gnt[c] && !cancel_i[c] && port_sc[c];
      resv_valid_d[c] = resv_set[c] || (resv_eff[c] && !resv_sc_done[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_resv_regs
    if (!rst_ni) begin
      resv_valid_q <= '0;
      wr_event_q   <= '0;
    end else begin
      resv_valid_q <= resv_valid_d;
      wr_event_q   <= bank_wr_valid;
    end
  end

  always_ff @(posedge clk_i) begin : proc_resv_data
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (resv_set[c]) begin
        resv_word_q[c] <= port_word[c];
      end
    end
    // The row is loaded with every access of the bank, written or not: it is used only with
    // wr_event_q, which alone carries the late cancel.
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (bank_access[b]) begin
        wr_row_q[b] <= bank_wr_row[b];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-port wait counters (aging); a port requests one bank at a time
  // ---------------------------------------------------------------------------------------------

  port_vec_t                     port_wait;
  port_vec_t                     waited_q;  // the port waited in the previous cycle
  logic      [NumPorts-1:0][7:0] wait_inc_q;  // the count after the previous cycle, if it waited
  logic      [NumPorts-1:0][7:0] wait_cnt;  // wait[p] of the document
  logic      [NumPorts-1:0][7:0] wait_inc;  // the count after one more waiting cycle
  port_vec_t                     aged_if_wait;  // the aged flag of the next cycle if p waits now
  port_vec_t                     aged_q;

  assign port_wait = req_valid_i & ~port_gnt;

  // wait[p] is kept as the incremented count of the previous cycle and whether the port waited
  // then: the grant reaches one flag per port, not the eight counter bits, which keeps the load
  // on gnt_o small. aged[p] = (T != 0) && (wait[p] >= T) of the next cycle, from the counter's
  // next value: wait_inc if the port waits in this cycle, else 0, which is never aged (T != 0).
  // Only the AND with port_wait follows the grant. A new T is seen one cycle late.
  always_comb begin : proc_aged_next
    for (int unsigned p = 0; p < NumPorts; p++) begin
      wait_cnt[p]     = waited_q[p] ? wait_inc_q[p] : 8'd0;
      wait_inc[p]     = (wait_cnt[p] == 8'hFF) ? wait_cnt[p] : wait_cnt[p] + 8'd1;
      aged_if_wait[p] = (aging_threshold_i != 8'd0) && (wait_inc[p] >= aging_threshold_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wait
    if (!rst_ni) begin
      waited_q   <= '0;
      wait_inc_q <= '0;
      aged_q     <= '0;
    end else begin
      waited_q   <= port_wait;
      wait_inc_q <= wait_inc;
      aged_q     <= port_wait & aged_if_wait;
    end
  end

  assign port_aged = aged_q;

  // ---------------------------------------------------------------------------------------------
  // Banks: arbiter, crossbar multiplexer, controller
  // ---------------------------------------------------------------------------------------------

  // The class weights are quasi-static registers of cluster control; this registered copy keeps
  // them off the request-to-grant path, so a weight change reaches the arbiters a cycle later.
  logic [dl_pkg::MaxClasses-1:0][7:0] class_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_class_weight
    if (!rst_ni) begin
      class_weight_q <= '0;
    end else begin
      class_weight_q <= class_weight_i;
    end
  end

  port_vec_t [NumBanks-1:0]                            bank_req;
  logic      [NumBanks-1:0][NumPorts-1:0][ClsBits-1:0] bank_class;  // class, for this bank only
  port_vec_t [NumBanks-1:0]                            bank_gnt;
  logic      [NumBanks-1:0]                            bank_busy;
  logic      [NumBanks-1:0][        31:0]              bank_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic        acc_valid;
    row_t        acc_row;
    logic        acc_rmw;
    logic        acc_write;
    logic        acc_sc;
    logic [ 3:0] acc_be;
    logic [31:0] acc_wdata;
    logic [ 3:0] acc_amo;
    logic        acc_cancel;

    // The class reaches each arbiter through an AND with the port's bank select: a port's class
    // matters only to the bank it requests, and each class input bit then has one gate's load
    // per bank instead of every arbiter's decode.
    always_comb begin : proc_bank_req
      for (int unsigned p = 0; p < NumPorts; p++) begin
        logic hit;
        hit              = lo_hit[p][b%NumLo] && hi_hit[p][b/NumLo];
        bank_req[b][p]   = lo_req[p][b%NumLo] && hi_hit[p][b/NumLo];
        bank_class[b][p] = hit ? port_class[p] : ClsBits'(dl_pkg::UrgentClass);
      end
    end

    dl_spm_arb #(
      .Cfg(Cfg)
    ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (bank_req[b]),
      .class_i       (bank_class[b]),
      .rmw_i         (port_rmw),
      .aged_i        (port_aged),
      .class_weight_i(class_weight_q),
      .urgent_limit_i(urgent_limit_i),
      .gnt_o         (bank_gnt[b]),
      .busy_o        (bank_busy[b])
    );

    // Crossbar: multiplexer by the index of the granted port. The one-hot grant is encoded
    // first, so that each grant bit drives a few OR gates and not the select of every data bit:
    // the grant also goes out on gnt_o, and the multiplexer's load stays off that path. The
    // index is 0 without a grant; the controller then ignores the multiplexed fields
    // (acc_valid low). cancel_i is late and only gates the write enable inside the controller.
    logic [PortIdxBits-1:0] acc_port;

    dl_onehot_to_bin #(
      .Width(NumPorts)
    ) u_gnt_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(bank_gnt[b]),
      .bin_o   (acc_port)
    );

    assign acc_row        = port_word[acc_port][WordBits-1:BankBits];
    assign acc_rmw        = port_rmw[acc_port];
    assign acc_write      = port_write[acc_port];
    assign acc_sc         = port_sc[acc_port];
    assign acc_be         = req_i[acc_port].req.be;
    assign acc_wdata      = req_i[acc_port].req.wdata;
    assign acc_amo        = req_i[acc_port].req.amo;
    // The cancel arrives last (the pair's full check): it meets the bank's grant in one AND-OR,
    // not a multiplexer behind the grant's encoding.
    assign acc_cancel     = |(bank_gnt[b] & cancel_i);

    // The arbiter grants exactly when the bank is not busy and has a request (work conserving),
    // so the access valid comes from the requests and puts no load on the grant.
    assign acc_valid      = !bank_busy[b] && (|bank_req[b]);
    assign bank_access[b] = acc_valid || bank_busy[b];

    dl_spm_bank #(
      .Cfg(Cfg)
    ) u_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .acc_valid_i(acc_valid),
      .acc_row_i  (acc_row),
      .acc_rmw_i  (acc_rmw),
      .acc_write_i(acc_write),
      .acc_sc_i   (acc_sc),
      .acc_be_i   (acc_be),
      .acc_wdata_i(acc_wdata),
      .acc_amo_i  (dl_pkg::dl_amo_e'(acc_amo)),
      .cancel_i   (acc_cancel),
      .rdata_o    (bank_rdata[b]),
      .wr_valid_o (bank_wr_valid[b]),
      .wr_row_o   (bank_wr_row[b])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Grants and response routing by the registered grant
  // ---------------------------------------------------------------------------------------------

  logic [NumPorts-1:0]               rsp_valid_q;
  logic [NumPorts-1:0][BankBits-1:0] rsp_bank_q;

  // gnt_o[p] is bank_gnt[bank of p][p]; the other banks do not grant p (they see no request
  // of it), so the port's grant is the OR over the banks: late signals only, no select by the
  // address bits behind the arbiters. The port's copy comes from dl_spm_port_gnt, kept apart in
  // synthesis so that it is built for delay; port_gnt, the same OR, serves the scratchpad's own
  // uses (response valid, wait counters, reservations, counters), so that they do not load the
  // port's copy.

  dl_spm_port_gnt #(
    .NumPorts(NumPorts),
    .NumBanks(NumBanks)
  ) u_port_gnt (
    .bank_gnt_i(bank_gnt),
    .gnt_o     (gnt_o)
  );

  always_comb begin : proc_port_gnt
    port_gnt = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      port_gnt |= bank_gnt[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_valid
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= port_gnt;
    end
  end

  // Loaded with every request, granted or not (the index matters only after a grant): the
  // grant does not reach the enable.
  always_ff @(posedge clk_i) begin : proc_rsp_bank
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (req_valid_i[p]) begin
        rsp_bank_q[p] <= port_bank[p];
      end
    end
  end

  always_comb begin : proc_rsp
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rsp_o[p]       = '0;
      rsp_o[p].rdata = bank_rdata[rsp_bank_q[p]];
      rsp_o[p].err   = 1'b0;
    end
  end

  assign rsp_valid_o = rsp_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------------

  dl_spm_counters #(
    .Cfg      (Cfg),
    .reg_req_t(reg_req_t),
    .reg_rsp_t(reg_rsp_t)
  ) u_counters (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .gnt_i      (port_gnt),
    .wait_i     (port_wait),
    .class_i    (port_class),
    .req_valid_i(reg_req_valid_i),
    .req_ready_o(reg_req_ready_o),
    .req_i      (reg_req_i),
    .rsp_valid_o(reg_rsp_valid_o),
    .rsp_ready_i(reg_rsp_ready_i),
    .rsp_o      (reg_rsp_o)
  );

`ifndef SYNTHESIS
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_gnt[b]))
    else $error("dl_spm: bank grant not one-hot");

    assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_gnt[b] & ~bank_req[b]) == '0)
    else $error("dl_spm: bank grant to a port that does not address the bank");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (bank_gnt[b] != '0) == (!bank_busy[b] && (bank_req[b] != '0)))
    else $error("dl_spm: bank access valid differs from its grant");

    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_busy[b] |-> bank_gnt[b] == '0)
    else $error("dl_spm: grant to a bank in the write cycle of an RMW");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ((bank_gnt[b] & port_rmw) != '0) |=> bank_busy[b])
    else $error("dl_spm: RMW grant without a busy write cycle");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o == port_gnt)
  else $error("dl_spm: the port's grant differs from the scratchpad's own copy");

  // The OR over the banks is the grant of the port's own bank.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_own_bank_assert
    logic [NumBanks-1:0] gnt_by_bank;
    for (genvar b = 0; b < NumBanks; b++) begin : gen_bit
      assign gnt_by_bank[b] = bank_gnt[b][p];
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o[p] == gnt_by_bank[port_bank[p]])
    else $error("dl_spm: port grant differs from the grant of its bank");
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_assert
    // The registered aged flag equals the compare of the current count while T is unchanged.
    assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(
      aging_threshold_i
    ) |-> port_aged[p] == ((aging_threshold_i != 8'd0) && (wait_cnt[p] >= aging_threshold_i)))
    else $error("dl_spm: registered aged flag differs from the wait compare");

    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o[p] |-> req_valid_i[p])
    else $error("dl_spm: grant without request");

    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o[p] |=> rsp_valid_o[p])
    else $error("dl_spm: response missing one cycle after the grant");

    assert property (@(posedge clk_i) disable iff (!rst_ni) !gnt_o[p] |=> !rsp_valid_o[p])
    else $error("dl_spm: response without a grant in the previous cycle");
  end

  for (genvar c = 0; c < NumCores; c++) begin : gen_resv_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !resv_valid_q[c] ##1 resv_valid_q[c] |->
                     $past(
      gnt_o[c] && port_lr[c] && !cancel_i[c] && !resv_clear_i[c]
    ))
    else $error("dl_spm: reservation set without an LR of its core");

    assert property (@(posedge clk_i) disable iff (!rst_ni) resv_clear_i[c] |=> !resv_valid_q[c])
    else $error("dl_spm: reservation survived its clear");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     gnt_o[c] && port_sc[c] && !resv_eff[c] |-> !port_write[c])
    else $error("dl_spm: SC without a valid reservation would write");
  end

  // A port that is not a core cannot make an SC succeed.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (port_sc_ok & ~port_vec_t'((1 << NumCores) - 1)) == '0)
  else $error("dl_spm: SC success on a port without a reservation");
`endif

endmodule
