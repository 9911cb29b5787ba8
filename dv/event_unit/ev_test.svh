// ev_test: the event unit's register test. One access at a time on the event page's target
// port, from a random requester (core slots with try_only = 1, the slave path, the debug
// module), on the page or, for core slots, through the alias page; every answer compared with
// ev_model (rdata, err, the requester in src). Between accesses, random event-line pulses (DMA,
// queues, groups). When the unit is quiet, the interrupt outputs are compared with the model:
// irq_host_o, each core's IrqPlatEvent and software bits, and its timer bit where MTIMECMP is 0
// or all ones. Directed steps first (every register, the error offsets, the host buffer and
// mask), then +ops random accesses.
class ev_test #(
  int unsigned NumCores    = 3,
  int unsigned NumBarriers = 2,
  int unsigned DmaChannels = 1,
  int unsigned NumQueues   = 2,
  int unsigned GroupSlots  = 1
);
  localparam int unsigned NumSrcs = NumCores + 3;

  virtual ev_if #(NumCores, DmaChannels, NumQueues, GroupSlots) vif;
  ev_model #(NumCores, NumBarriers)                             model;
  dl_common_tb_pkg::dl_tb_report                                rpt;
  int unsigned                                                  accesses;
  int unsigned                                                  errs;
  int unsigned                                                  pulses;
  int unsigned                                                  irq_checks;

  function new(virtual ev_if #(NumCores, DmaChannels, NumQueues, GroupSlots) vif);
    this.vif   = vif;
    model      = new();
    rpt        = new("event");
    accesses   = 0;
    errs       = 0;
    pulses     = 0;
    irq_checks = 0;
  endfunction

  task access (int unsigned src, bit alias_page, logic [11:0] offset, bit we,
               logic [31:0] wdata = '0, logic [3:0] be = 4'hf);
    dl_pkg::dl_reg_rsp_t        rsp;
    logic                [31:0] rdata;
    bit                         err;
    bit                         known;
    bit                         ready;
    longint                     waited;
    @(negedge vif.clk_i);
    vif.req_valid = 1'b1;
    vif.req_alias = alias_page;
    vif.req = '{
      offset: offset,
      we: we,
      be: be,
      wdata: wdata,
      src: dl_pkg::RegSrcBits'(src),
      try_only: 1'b1
    };
    do @(negedge vif.clk_i); while (!vif.s_req_ready);
    vif.req_valid = 1'b0;
    vif.req       = dl_pkg::dl_reg_req_t'({$urandom, $urandom});
    model.access(src, alias_page, offset, we, be, wdata, rdata, err, known);
    accesses++;
    if (err) errs++;
    // the response, with random backpressure
    waited = 0;
    ready  = 1'b0;
    forever begin
      if (vif.s_rsp_valid && ready) break;
      ready         = dl_common_tb_pkg::dl_tb_chance(60);
      vif.rsp_ready = ready;
      @(negedge vif.clk_i);
      if (++waited > 200) begin
        rpt.error($sformatf("no response to the access at %h", offset));
        return;
      end
    end
    vif.rsp_ready = 1'b0;
    rsp = vif.s_rsp;
    rpt.check(
      (rsp.err === err) && (rsp.src === dl_pkg::RegSrcBits'(src))
              && (!known || (rsp.rdata === rdata)),
      $sformatf(
      "%s %s%h from %0d: rdata %h err %0d src %0d, the model expects %h err %0d%s",
      we ? "write" : "read",
      alias_page ? "alias " : "",
      offset,
      src,
      rsp.rdata,
      rsp.err,
      rsp.src,
      rdata,
      err,
      known ? "" : " (rdata not predicted)"
      ));
  endtask

  // One random pulse on the unit's event lines, entered in the model (the unit has it in its
  // buffers in the next cycle).
  task pulse();
    logic [31:0] lines;
    @(negedge vif.clk_i);
    vif.dma_event = DmaChannels'($urandom);
    vif.wq_event = NumQueues'($urandom);
    vif.group_event = GroupSlots'($urandom);
    lines = (32'(vif.dma_event) << 8) | (32'(vif.wq_event) << 12) | (32'(vif.group_event) << 20);
    @(negedge vif.clk_i);
    vif.dma_event   = '0;
    vif.wq_event    = '0;
    vif.group_event = '0;
    model.pulse(lines, '1, 1'b1);
    pulses++;
  endtask

  task check_irqs();
    repeat (4) @(negedge vif.clk_i);
    irq_checks++;
    rpt.check(vif.irq_host === ((model.host_buf & model.host_mask) != 0), $sformatf(
              "irq_host_o %b, host buffer %h mask %h", vif.irq_host, model.host_buf, model.host_mask
              ));
    for (int unsigned c = 0; c < NumCores; c++) begin
      rpt.check(
        vif.irq[c].platform[dl_pkg::IrqPlatEvent] === ((model.ev_buf[c] & model.ev_mask[c]) != 0),
        $sformatf(
        "core %0d event interrupt %b, buffer %h mask %h",
        c,
        vif.irq[c].platform[dl_pkg::IrqPlatEvent],
        model.ev_buf[c],
        model.ev_mask[c]
        ));
      rpt.check(vif.irq[c].software === model.msip[c], $sformatf(
                "core %0d software interrupt %b, MSIP %b", c, vif.irq[c].software, model.msip[c]));
      if ((model.mtimecmp[c] == '1) || (model.mtimecmp[c] == '0)) begin
        rpt.check(vif.irq[c].timer === (model.mtimecmp[c] == '0), $sformatf(
                  "core %0d timer interrupt %b, MTIMECMP %h", c, vif.irq[c].timer, model.mtimecmp[c]
                  ));
      end
    end
  endtask

  function logic [11:0] random_offset(bit alias_page);
    int unsigned c;
    c = $urandom_range(NumCores);  // one past the cores: error offsets
    if (alias_page) begin
      case ($urandom_range(
        3
      ))
        0: return 12'($urandom_range(7) * 4);
        1: return 12'h100 + 12'($urandom_range(NumBarriers) * 16) + 12'($urandom_range(1) * 4);
        2: return 12'h000 + 12'($urandom_range(2) * 4);
        default: return 12'($urandom_range(255) * 4);
      endcase
    end
    case ($urandom_range(
      7
    ))
      0: return 12'($urandom_range(11) * 4);
      1: return 12'h100 + 12'($urandom_range(NumBarriers) * 16) + 12'($urandom_range(1) * 4);
      2, 3, 4: return 12'h200 + 12'(c * 32) + 12'($urandom_range(7) * 4);
      5: return 12'h020 + 12'($urandom_range(2) * 4);
      6: return 12'h004;
      default: return 12'($urandom_range(1023) * 4);
    endcase
  endfunction

  // random write data: MSIP and the trigger's fields as the registers define them; the masks
  // without the reserved lines
  function logic [31:0] random_wdata(logic [11:0] offset);
    logic [31:0] v;
    v = $urandom;
    if ((offset >= 12'h200) && (offset[4:0] == 5'h10)) return {31'b0, v[0]};
    if (offset == 12'h004) return {7'b0, v[24], 5'b0, v[18:16], 8'b0, v[7:0]};
    if ((offset[4:0] == 5'h14) || (offset[4:0] == 5'h18)) begin
      if (v[3:0] == 0) return '0;
      if (v[3:0] == 1) return '1;
    end
    return {8'b0, v[23:0]};
  endfunction

  task random_access();
    int unsigned        src;
    bit                 alias_page;
    bit                 we;
    logic        [11:0] offset;
    logic        [ 3:0] be;
    src        = $urandom_range(NumSrcs - 1);
    alias_page = (src < NumCores) && dl_common_tb_pkg::dl_tb_chance(30);
    offset     = random_offset(alias_page);
    // BAR_WAIT is not read here (nobody waits at a barrier in this test)
    if (offset[3:0] == 4'h8 && (offset >= 12'h100) && (offset < 12'h180)) offset[3:0] = 4'h0;
    we = dl_common_tb_pkg::dl_tb_chance(50);
    be = we && dl_common_tb_pkg::dl_tb_chance(25) ? 4'($urandom_range(15, 1)) : 4'hf;
    access (src, alias_page, offset, we, random_wdata(offset), be);
  endtask

  task run(int unsigned ops);
    // every register once, then the error offsets
    for (int unsigned o = 0; o < 12'h400; o += 4) begin
      if ((o >= 12'h100) && (o < 12'h180) && (o[3:0] == 4'h8)) continue;
      access (NumCores, 1'b0, 12'(o), 1'b0);
    end
    check_irqs();
    // the host buffer and mask: trigger, mask, clear
    access (NumCores, 1'b0, 12'h020, 1'b1, 32'h0000_00f0);
    access (NumCores + 2, 1'b0, 12'h004, 1'b1, 32'h0100_0030);
    access (NumCores, 1'b0, 12'h024, 1'b0);
    access (NumCores, 1'b0, 12'h020, 1'b0);
    check_irqs();
    access (NumCores, 1'b0, 12'h020, 1'b1, 32'h0000_0f00);
    access (NumCores, 1'b0, 12'h020, 1'b0);
    check_irqs();
    pulse();
    access (NumCores, 1'b0, 12'h024, 1'b0);
    check_irqs();
    access (NumCores, 1'b0, 12'h028, 1'b1, 32'hffff_ffff);
    access (NumCores, 1'b0, 12'h024, 1'b0);
    check_irqs();
    // a core's own block through the alias page
    for (int unsigned c = 0; c < NumCores; c++) begin
      access (c, 1'b1, 12'h000, 1'b1, 32'h00ff_ffff);
      access (NumCores, 1'b0, 12'h004, 1'b1, 32'h0007_0005);
      access (c, 1'b1, 12'h004, 1'b0);
      access (c, 1'b1, 12'h010, 1'b1, 32'h1);
      check_irqs();
      access (c, 1'b1, 12'h00c, 1'b0);
      access (c, 1'b1, 12'h00c, 1'b0);
      access (c, 1'b1, 12'h014, 1'b1, 32'h0);
      access (c, 1'b1, 12'h018, 1'b1, 32'h0);
      check_irqs();
    end
    for (int unsigned i = 0; i < ops; i++) begin
      random_access();
      if (dl_common_tb_pkg::dl_tb_chance(10)) pulse();
      if (dl_common_tb_pkg::dl_tb_chance(10)) check_irqs();
    end
    check_irqs();
  endtask
endclass
