// dl_cluster_ctrl: cluster control registers (page PageClusterCtrl).
// Drives per-core fetch enable, boot address and QoS class, the slave lanes' AxQOS-to-class map,
// the scratchpad arbiter's class weights, urgent-grant limit and aging threshold, the fabric upper
// address bits and an L1 invalidate pulse; collects the cluster's host interrupt sources into a
// sticky status with an enable mask and drives irq_host_o. Read-only identification and
// configuration registers describe the build.
// Register port: request valid/ready, response valid/ready. A request is accepted when no
// response is waiting (or the waiting one leaves this cycle); its response follows one cycle
// later. Writes take effect in the cycle after acceptance. Offsets outside the map answer err.
// irq_host_o is registered. l1_invalidate_o is a one-cycle pulse.
module dl_cluster_ctrl #(
  parameter  dl_pkg::dl_cfg_t Cfg           = dl_pkg::DlCfgFlowOffload,
  parameter  type             req_t         = dl_pkg::dl_reg_req_t,
  parameter  type             rsp_t         = dl_pkg::dl_reg_rsp_t,
  parameter  int unsigned     NumIrqSources = 32,
  localparam int unsigned     UpperBits     = Cfg.AxiAddrBits - 31
) (
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  // register target port
  input  logic                                                 req_valid_i,
  output logic                                                 req_ready_o,
  input  req_t                                                 req_i,
  output logic                                                 rsp_valid_o,
  input  logic                                                 rsp_ready_i,
  output rsp_t                                                 rsp_o,
  // per-core control
  output logic [      Cfg.NumCores-1:0]                        fetch_enable_o,
  output logic [      Cfg.NumCores-1:0][                 31:0] boot_addr_o,
  output logic [      Cfg.NumCores-1:0][dl_pkg::ClassBits-1:0] core_class_o,
  // QoS configuration
  output logic [                  15:0][dl_pkg::ClassBits-1:0] axqos_class_map_o,
  output logic [dl_pkg::MaxClasses-1:0][                  7:0] class_weight_o,
  output logic [                   7:0]                        urgent_limit_o,
  output logic [                   7:0]                        aging_threshold_o,
  // fabric and instruction cache
  output logic [         UpperBits-1:0]                        fabric_upper_bits_o,
  output logic                                                 l1_invalidate_o,
  // host interrupt
  input  logic [     NumIrqSources-1:0]                        irq_source_i,
  output logic                                                 irq_host_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_cluster_ctrl: invalid configuration");
  end
  if (NumIrqSources < 1 || NumIrqSources > 32) begin : gen_irq_check
    $fatal(1, "dl_cluster_ctrl: NumIrqSources must be 1 to 32");
  end

  // Register offsets (byte addresses inside the page).
  localparam logic [11:0] OffId = 12'h000;
  localparam logic [11:0] OffVersion = 12'h004;
  localparam logic [11:0] OffConfig0 = 12'h008;
  localparam logic [11:0] OffConfig1 = 12'h00C;
  localparam logic [11:0] OffFetchEn = 12'h010;
  localparam logic [11:0] OffL1Inval = 12'h014;
  localparam logic [11:0] OffFabUpper = 12'h018;
  localparam logic [11:0] OffArbCtrl = 12'h01C;
  localparam logic [11:0] OffWeights = 12'h020;
  localparam logic [11:0] OffCoreClass = 12'h024;
  localparam logic [11:0] OffAxqosMap = 12'h028;
  localparam logic [11:0] OffIrqStatus = 12'h030;
  localparam logic [11:0] OffIrqEnable = 12'h034;
  localparam logic [11:0] OffIrqSet = 12'h038;
  localparam logic [11:0] OffBootAddr0 = 12'h040;

  localparam logic [31:0] IdValue = 32'h444C_4343;  // "DLCC"
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  localparam logic [7:0] WeightReset = 8'd1;
  localparam logic [7:0] UrgentLimitReset = 8'd4;
  localparam logic [7:0] AgingThresholdReset = 8'd64;
  localparam logic [dl_pkg::ClassBits-1:0] DefaultClass = dl_pkg::ClassBits'(1);

  // ---------------------------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------------------------

  logic                            accept;
  logic                            do_write;
  logic [                    31:0] wmask;
  logic [                    31:0] read_data;
  logic                            read_ok;
  logic [                    11:0] word_offset;
  logic                            is_boot_addr;
  logic [$clog2(Cfg.NumCores)-1:0] boot_index;

  assign do_write    = accept && req_i.we;
  assign word_offset = {req_i.offset[11:2], 2'b00};

  // No register here blocks, and byte offsets inside a word select nothing.
  logic unused_req_bits;
  assign unused_req_bits = ^{req_i.try_only, req_i.offset[1:0]};

  always_comb begin : proc_wmask
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{req_i.be[b]}};
    end
  end

  assign is_boot_addr = (word_offset >= OffBootAddr0)
                     && (word_offset < OffBootAddr0 + 12'(4 * Cfg.NumCores));
  assign boot_index = $clog2(Cfg.NumCores)'((word_offset - OffBootAddr0) >> 2);

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  logic [      Cfg.NumCores-1:0]                        fetch_enable_q;
  logic [      Cfg.NumCores-1:0][                 31:0] boot_addr_q;
  logic [      Cfg.NumCores-1:0][dl_pkg::ClassBits-1:0] core_class_q;
  logic [                  15:0][dl_pkg::ClassBits-1:0] axqos_map_q;
  logic [dl_pkg::MaxClasses-1:0][                  7:0] weight_q;
  logic [                   7:0]                        urgent_limit_q;
  logic [                   7:0]                        aging_threshold_q;
  logic [         UpperBits-1:0]                        fabric_upper_q;
  logic                                                 l1_invalidate_q;
  logic [     NumIrqSources-1:0]                        irq_status_q;
  logic [     NumIrqSources-1:0]                        irq_enable_q;
  logic                                                 irq_host_q;

  logic [                  31:0]                        fetch_en_word;
  logic [                  31:0]                        core_class_word;
  logic [                  31:0]                        axqos_map_word;
  logic [                  31:0]                        weights_word;
  logic [                  31:0]                        irq_status_word;
  logic [                  31:0]                        irq_enable_word;

  assign fetch_en_word   = 32'(fetch_enable_q);
  assign core_class_word = 32'(core_class_q);
  assign axqos_map_word  = 32'(axqos_map_q);
  assign weights_word    = 32'(weight_q);
  assign irq_status_word = 32'(irq_status_q);
  assign irq_enable_word = 32'(irq_enable_q);

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_core_regs
    if (!rst_ni) begin
      fetch_enable_q <= '0;
      core_class_q   <= {Cfg.NumCores{DefaultClass}};
      for (int c = 0; c < Cfg.NumCores; c++) begin
        boot_addr_q[c] <= dl_pkg::BootAddrDefault;
      end
    end else if (do_write) begin
      if (word_offset == OffFetchEn) begin
        fetch_enable_q <= Cfg.NumCores'(merge(fetch_en_word, req_i.wdata, wmask));
      end
      if (word_offset == OffCoreClass) begin
        core_class_q <= ($bits(core_class_q))'(merge(core_class_word, req_i.wdata, wmask));
      end
      if (is_boot_addr) begin
        boot_addr_q[boot_index] <= merge(boot_addr_q[boot_index], req_i.wdata, wmask);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_qos_regs
    if (!rst_ni) begin
      axqos_map_q       <= {16{DefaultClass}};
      weight_q          <= {dl_pkg::MaxClasses{WeightReset}};
      urgent_limit_q    <= UrgentLimitReset;
      aging_threshold_q <= AgingThresholdReset;
    end else if (do_write) begin
      if (word_offset == OffAxqosMap) begin
        axqos_map_q <= ($bits(axqos_map_q))'(merge(axqos_map_word, req_i.wdata, wmask));
      end
      if (word_offset == OffWeights) begin
        weight_q <= merge(weights_word, req_i.wdata, wmask);
      end
      if (word_offset == OffArbCtrl) begin
        if (req_i.be[0]) urgent_limit_q <= req_i.wdata[7:0];
        if (req_i.be[1]) aging_threshold_q <= req_i.wdata[15:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_fabric_regs
    if (!rst_ni) begin
      fabric_upper_q  <= '0;
      l1_invalidate_q <= 1'b0;
    end else begin
      l1_invalidate_q <= do_write && (word_offset == OffL1Inval) && req_i.be[0] && req_i.wdata[0];
      if (do_write && (word_offset == OffFabUpper)) begin
        fabric_upper_q <= UpperBits'(merge(32'(fabric_upper_q), req_i.wdata, wmask));
      end
    end
  end

  // Sticky status: a source sets its bit; a write of 1 to IRQ_STATUS clears it, a write of 1 to
  // IRQ_SET sets it. A source that is high in the clearing cycle keeps its bit set.
  logic [NumIrqSources-1:0] irq_clear;
  logic [NumIrqSources-1:0] irq_set;

  assign irq_clear = (do_write && word_offset == OffIrqStatus)
                   ? NumIrqSources'(req_i.wdata & wmask) : '0;
  assign irq_set   = (do_write && word_offset == OffIrqSet)
                   ? NumIrqSources'(req_i.wdata & wmask) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_irq_regs
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_host_q   <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set | irq_source_i;
      irq_host_q   <= |(irq_status_q & irq_enable_q);
      if (do_write && (word_offset == OffIrqEnable)) begin
        irq_enable_q <= NumIrqSources'(merge(irq_enable_word, req_i.wdata, wmask));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------

  logic [31:0] config0;
  logic [31:0] config1;

  assign config0 = {
    4'(Cfg.NumClasses),
    4'(Cfg.NumQueues),
    4'(Cfg.DmaChannels),
    8'(Cfg.NumBanks),
    4'(Cfg.L1Ways),
    4'(Cfg.L1Mshrs),
    4'(Cfg.NumCores)
  };
  assign config1 = {
    8'($clog2(Cfg.BankWords)),
    8'($clog2(Cfg.L0Bytes)),
    8'($clog2(Cfg.L1Bytes)),
    8'(Cfg.MstDataBits / 8)
  };

  always_comb begin : proc_read
    read_ok   = 1'b1;
    read_data = '0;
    if (is_boot_addr) begin
      read_data = boot_addr_q[boot_index];
    end else begin
      case (word_offset)
        OffId:        read_data = IdValue;
        OffVersion:   read_data = VersionValue;
        OffConfig0:   read_data = config0;
        OffConfig1:   read_data = config1;
        OffFetchEn:   read_data = fetch_en_word;
        OffL1Inval:   read_data = '0;
        OffFabUpper:  read_data = 32'(fabric_upper_q);
        OffArbCtrl:   read_data = {16'h0, aging_threshold_q, urgent_limit_q};
        OffWeights:   read_data = weights_word;
        OffCoreClass: read_data = core_class_word;
        OffAxqosMap:  read_data = axqos_map_word;
        OffIrqStatus: read_data = irq_status_word;
        OffIrqEnable: read_data = irq_enable_word;
        OffIrqSet:    read_data = '0;
        default:      read_ok = 1'b0;
      endcase
    end
  end

  // One response register: the request is taken when no response waits or the waiting one is
  // taken; a write to a read-only register is ignored without an error (read_ok covers only
  // the offsets that exist).
  dl_reg_rsp #(
    .rsp_t(rsp_t)
  ) u_rsp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_we_i   (req_i.we),
    .req_src_i  (req_i.src),
    .req_ready_o(req_ready_o),
    .accept_o   (accept),
    .read_data_i(read_data),
    .read_ok_i  (read_ok),
    .rsp_valid_o(rsp_valid_o),
    .rsp_ready_i(rsp_ready_i),
    .rsp_o      (rsp_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  assign fetch_enable_o      = fetch_enable_q;
  assign boot_addr_o         = boot_addr_q;
  assign core_class_o        = core_class_q;
  assign axqos_class_map_o   = axqos_map_q;
  assign class_weight_o      = weight_q;
  assign urgent_limit_o      = urgent_limit_q;
  assign aging_threshold_o   = aging_threshold_q;
  assign fabric_upper_bits_o = fabric_upper_q;
  assign l1_invalidate_o     = l1_invalidate_q;
  assign irq_host_o          = irq_host_q;

`ifndef SYNTHESIS
  // The invalidate is a single-cycle pulse per write.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_invalidate_o |=> !l1_invalidate_o || $past(
    do_write
  ));
`endif

endmodule
