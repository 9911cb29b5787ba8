// tb_top: top-level test bench of dl_cluster at one preset. clk_core 2.5 ns, clk_fabric 2.0 ns
// (asynchronous to each other). The AXI master port is served by the AXI memory agent (fabric
// memory with the programs), the AXI slave port is driven by the AXI master agent (the host),
// the APB debug port by the APB agent, interrupt lines are low. Each core's commit trace is seen
// through a top_trace_if on the core's gated clock; the redundancy unit's boundary (core and
// slot bundles) through top_inject_if, which also carries the upsets that the grouping tests
// force into a core's output bundle or register file. The test (+test=<name>) runs from
// top_tb_pkg; it ends the simulation with PASS or FAIL and the exit code.
`include "dl_typedef.svh"

module tb_top #(
  parameter int unsigned Preset = 0
);
  localparam dl_pkg::dl_cfg_t Cfg = dl_pkg::dl_cfg_preset(Preset);
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumGroupSlots = dl_pkg::dl_group_slots(Cfg);
  `DL_CLUSTER_TYPEDEFS(Cfg)

  logic clk_core;
  logic clk_fabric;
  initial clk_core = 1'b0;
  always #1.25 clk_core = !clk_core;
  initial clk_fabric = 1'b0;
  always #1.0 clk_fabric = !clk_fabric;

  top_ctrl_if ctrl (
    .clk_core_i  (clk_core),
    .clk_fabric_i(clk_fabric)
  );

  // the AXI links, both in clk_fabric; the agents' resets follow the cluster's
  dl_axi_if mst_axi (
    .clk_i (clk_fabric),
    .rst_ni(ctrl.rst_n)
  );
  dl_axi_if slv_axi (
    .clk_i (clk_fabric),
    .rst_ni(ctrl.rst_n)
  );

  dl_slv_req_t  slv_req;
  dl_slv_resp_t slv_resp;
  dl_mst_req_t  mst_req;
  dl_mst_resp_t mst_resp;
  dl_apb_req_t  apb_req;
  dl_apb_resp_t apb_resp;
  logic         mst_idle;
  logic              [NumGroupSlots-1:0] fault_valid;
  dl_pkg::dl_fault_e [NumGroupSlots-1:0] fault_code;

  always_comb begin
    ctrl.fault_valid = '0;
    ctrl.fault_code  = '{default: dl_pkg::FaultNone};
    for (int g = 0; g < NumGroupSlots; g++) begin
      ctrl.fault_valid[g] = fault_valid[g];
      ctrl.fault_code[g]  = fault_code[g];
    end
  end

  // The APB debug port, driven by the APB agent (dv/agents/apb) on clk_fabric.
  dl_apb_if apb_bus (
    .clk_i (clk_fabric),
    .rst_ni(ctrl.rst_n)
  );

  assign apb_req.paddr   = apb_bus.paddr;
  assign apb_req.pprot   = apb_bus.pprot;
  assign apb_req.psel    = apb_bus.psel;
  assign apb_req.penable = apb_bus.penable;
  assign apb_req.pwrite  = apb_bus.pwrite;
  assign apb_req.pwdata  = apb_bus.pwdata;
  assign apb_req.pstrb   = apb_bus.pstrb;
  assign apb_bus.pready  = apb_resp.pready;
  assign apb_bus.prdata  = apb_resp.prdata;
  assign apb_bus.pslverr = apb_resp.pslverr;

  dl_cluster #(
    .Cfg           (Cfg),
    .axi_slv_req_t (dl_slv_req_t),
    .axi_slv_resp_t(dl_slv_resp_t),
    .axi_mst_req_t (dl_mst_req_t),
    .axi_mst_resp_t(dl_mst_resp_t),
    .apb_req_t     (dl_apb_req_t),
    .apb_resp_t    (dl_apb_resp_t)
  ) u_dut (
    .clk_core_i   (clk_core),
    .clk_fabric_i (clk_fabric),
    .rst_ni       (ctrl.rst_n),
    .test_mode_i  (ctrl.test_mode),
    .slv_req_i    (slv_req),
    .slv_resp_o   (slv_resp),
    .mst_req_o    (mst_req),
    .mst_resp_i   (mst_resp),
    .apb_req_i    (apb_req),
    .apb_resp_o   (apb_resp),
    .irq_i        (ctrl.irq),
    .fault_valid_o(fault_valid),
    .fault_code_o (fault_code),
    .irq_host_o   (ctrl.irq_host)
  );

  dl_axi_tb_bridge #(
    .req_t (dl_mst_req_t),
    .resp_t(dl_mst_resp_t)
  ) u_mst_bridge (
    .req_i (mst_req),
    .resp_o(mst_resp),
    .bus   (mst_axi)
  );

  dl_axi_master_bridge #(
    .req_t (dl_slv_req_t),
    .resp_t(dl_slv_resp_t)
  ) u_slv_bridge (
    .bus   (slv_axi),
    .req_o (slv_req),
    .resp_i(slv_resp)
  );

  // AXI rules on the master port, checked by assertion.
  dl_axi_master_checker #(
    .req_t (dl_mst_req_t),
    .resp_t(dl_mst_resp_t)
  ) u_mst_check (
    .clk_i (clk_fabric),
    .rst_ni(ctrl.rst_n),
    .req_i (mst_req),
    .resp_i(mst_resp),
    .idle_o(mst_idle)
  );

  // An idle debug port must never see a response (PREADY only in the access phase).
  assert property (@(posedge clk_fabric) disable iff (!ctrl.rst_n) !apb_req.psel |=>
                   !apb_resp.pready)
  else $error("tb_top: APB response without an access");

  top_trace_if tif[NumCores] ();

  for (genvar c = 0; c < NumCores; c++) begin : gen_trace
    assign tif[c].clk_i  = u_dut.gen_slot[c].clk_gated;
    assign tif[c].rst_ni = u_dut.rst_core_n;
    assign tif[c].trace  = u_dut.gen_slot[c].trace;
  end

  // The trace interfaces are indexed by a constant in each generate branch.
  for (genvar c = 0; c < NumCores; c++) begin : gen_trace_vif
    initial top_tb_pkg::top_vifs::trace[c] = tif[c];
  end

  // The redundancy unit's boundary (names of the top-level document) and the upsets the
  // grouping tests inject there.
  top_inject_if inj (.clk_core_i(clk_core));

  for (genvar c = 0; c < dl_pkg::MaxCores; c++) begin : gen_inject_view
    if (c < NumCores) begin : gen_core
      assign inj.core_out[c]      = u_dut.core_out[c];
      assign inj.core_in[c]       = u_dut.core_in[c];
      assign inj.core_hold[c]     = u_dut.gen_slot[c].u_core.hold_i;
      assign inj.core_clk[c]      = u_dut.gen_slot[c].clk_gated;
      assign inj.slot_out[c]      = u_dut.slot_out[c];
      assign inj.slot_in[c]       = u_dut.slot_in[c];
      assign inj.spm_req_valid[c] = u_dut.spm_req_valid[c];
      assign inj.spm_gnt[c]       = u_dut.spm_gnt[c];
      assign inj.spm_cancel[c]    = u_dut.spm_cancel[c];
      assign inj.reg_req_valid[c] = u_dut.reg_src_req_valid[c];
      assign inj.fab_req_valid[c] = u_dut.fab_req_valid[c];
      assign inj.resv_clear[c]    = u_dut.resv_clear[c];
      assign inj.l0_inval[c]      = u_dut.l0_helper_inval[c];
      assign inj.core_clear[c]    = u_dut.gen_slot[c].u_core.clear_i;
      assign inj.l0_kill[c]       = u_dut.fetch_kill[c];
      assign inj.reg_req_ready[c] = u_dut.reg_src_req_ready[c];
      assign inj.reg_rsp_valid[c] = u_dut.reg_src_rsp_valid[c];
      assign inj.fab_gnt[c]       = u_dut.fab_gnt[c];
      assign inj.fab_rsp_valid[c] = u_dut.fab_rsp_valid[c];
      assign inj.restore_valid[c] = u_dut.gen_slot[c].u_core.restore_valid_i;
      assign inj.restore[c]       = u_dut.gen_slot[c].u_core.restore_i;
      assign inj.core_rsp_valid[c] = {u_dut.gen_slot[c].u_core.fetch_rsp_valid_i,
                                      u_dut.gen_slot[c].u_core.data_rsp_valid_i};
    end else begin : gen_absent
      assign inj.core_out[c]      = '0;
      assign inj.core_in[c]       = '0;
      assign inj.core_hold[c]     = 1'b0;
      assign inj.core_clk[c]      = 1'b0;
      assign inj.slot_out[c]      = '0;
      assign inj.slot_in[c]       = '0;
      assign inj.spm_req_valid[c] = 1'b0;
      assign inj.spm_gnt[c]       = 1'b0;
      assign inj.spm_cancel[c]    = 1'b0;
      assign inj.reg_req_valid[c] = 1'b0;
      assign inj.fab_req_valid[c] = 1'b0;
      assign inj.resv_clear[c]    = 1'b0;
      assign inj.l0_inval[c]      = 1'b0;
      assign inj.core_clear[c]    = 1'b0;
      assign inj.l0_kill[c]       = 1'b0;
      assign inj.reg_req_ready[c] = 1'b0;
      assign inj.reg_rsp_valid[c] = 1'b0;
      assign inj.fab_gnt[c]       = 1'b0;
      assign inj.fab_rsp_valid[c] = 1'b0;
      assign inj.restore_valid[c] = 1'b0;
      assign inj.restore[c]       = '0;
      assign inj.core_rsp_valid[c] = '0;
    end
  end

  // Upsets are applied 0.2 ns after a rising clk_core edge, when the cycle's values have
  // settled, and a forced bundle is released 0.2 ns after the next edge: the flops of the
  // cluster sample the upset value at exactly one edge. The force holds the whole bundle, so
  // its combinational parts keep their values of that cycle too.
  for (genvar c = 0; c < NumCores; c++) begin : gen_upset
    dl_hmr_pkg::core_out_t forced;
    always begin
      @(posedge clk_core);
      #0.2;
      if (inj.force_req[c] && (!inj.force_need_data || u_dut.core_out[c].data_req_valid) &&
          (!inj.force_need_fetch || u_dut.core_out[c].fetch_req_valid)) begin
        forced = u_dut.core_out[c] ^ inj.force_mask;
        force u_dut.core_out[c] = forced;
        inj.force_cycle  = ctrl.cycle;
        inj.force_req[c] = 1'b0;
        @(posedge clk_core);
        #0.2;
        release u_dut.core_out[c];
        inj.force_done = 1'b1;
      end
      if (inj.rf_req[c]) begin
        u_dut.gen_slot[c].u_core.u_regfile.regs_q[inj.rf_reg] ^= 32'(1) << inj.rf_bit;
        inj.rf_cycle  = ctrl.cycle;
        inj.rf_req[c] = 1'b0;
        inj.rf_done   = 1'b1;
      end
      // pipeline upset: the first slot of the EX/MEM register holding an instruction of the
      // requested kind gets one bit inverted (the register reloads at the next edge)
      if (inj.pipe_req[c]) begin
        for (int s = 0; s < 2; s++) begin
          if (inj.pipe_req[c] && u_dut.gen_slot[c].u_core.u_ex.mem_valid_q[s] &&
              pipe_fits(u_dut.gen_slot[c].u_core.u_ex.mem_q[s])) begin
            // The core's data request register holds a copy of the access in MEM (its address
            // and store data): an upset of the access's field hits the copy that goes out too,
            // where the register holds this access; the copies' equality check stands down.
            case (inj.pipe_field)
              0: u_dut.gen_slot[c].u_core.u_ex.mem_q[s].result ^= 32'(1) << inj.pipe_bit;
              1: begin
                if (u_dut.gen_slot[c].u_core.u_lsu.req_q.valid &&
                    u_dut.gen_slot[c].u_core.u_lsu.req_q.fields.addr ==
                    u_dut.gen_slot[c].u_core.u_ex.mem_q[s].addr) begin
                  u_dut.gen_slot[c].u_core.u_lsu.req_q.fields.addr ^= 32'(1) << inj.pipe_bit;
                end
                u_dut.gen_slot[c].u_core.u_ex.mem_q[s].addr ^= 32'(1) << inj.pipe_bit;
              end
              default: begin
                if (u_dut.gen_slot[c].u_core.u_lsu.req_q.valid &&
                    u_dut.gen_slot[c].u_core.u_lsu.req_q.fields.wdata ==
                    u_dut.gen_slot[c].u_core.u_ex.mem_q[s].wdata) begin
                  u_dut.gen_slot[c].u_core.u_lsu.req_q.fields.wdata ^= 32'(1) << inj.pipe_bit;
                end
                u_dut.gen_slot[c].u_core.u_ex.mem_q[s].wdata ^= 32'(1) << inj.pipe_bit;
              end
            endcase
            u_dut.gen_slot[c].u_core.u_lsu.shadow_upset = 1'b1;
            inj.pipe_cycle  = ctrl.cycle;
            inj.pipe_req[c] = 1'b0;
            inj.pipe_done   = 1'b1;
          end
        end
      end
    end
  end

  // The event unit's and the work queues' ports (top_unit_monitor). The make fragments of their
  // tests define TOP_HAS_EVENT and TOP_HAS_WQ where dl_cluster instantiates u_event and u_wq.
  top_unit_if uif (.clk_core_i(clk_core));
  `include "top_unit_probe.svh"

  // The DMA unit's boundary for the DMA tests (top_test_dma*.svh), four channels and four word
  // ports wide (top_dma_if's MaxChannels and MaxPorts).
  localparam int unsigned DmaViewWidth = 4;
  top_dma_if dma_if (.clk_i(clk_core));

  for (genvar ch = 0; ch < DmaViewWidth; ch++) begin : gen_dma_view
    if (ch < Cfg.DmaChannels) begin : gen_chan
      assign dma_if.event_pulse[ch] = u_dut.dma_event[ch];
      assign dma_if.ar_valid[ch]    = u_dut.dma_fab_req[ch].ar_valid;
      assign dma_if.ar_hs[ch]       = u_dut.dma_fab_req[ch].ar_valid &&
                                      u_dut.dma_fab_rsp[ch].ar_ready;
      assign dma_if.w_hs[ch]        = u_dut.dma_fab_req[ch].w_valid &&
                                      u_dut.dma_fab_rsp[ch].w_ready;
    end else begin : gen_absent
      assign dma_if.event_pulse[ch] = 1'b0;
      assign dma_if.ar_valid[ch]    = 1'b0;
      assign dma_if.ar_hs[ch]       = 1'b0;
      assign dma_if.w_hs[ch]        = 1'b0;
    end
  end
  for (genvar p = 0; p < DmaViewWidth; p++) begin : gen_dma_spm_view
    if (p < Cfg.DmaWordPorts) begin : gen_port
      assign dma_if.spm_wr[p] = u_dut.spm_req_valid[NumCores+p] && u_dut.spm_gnt[NumCores+p] &&
                                u_dut.spm_req[NumCores+p].req.we;
      assign dma_if.spm_rd[p] = u_dut.spm_req_valid[NumCores+p] && u_dut.spm_gnt[NumCores+p] &&
                                !u_dut.spm_req[NumCores+p].req.we;
    end else begin : gen_absent
      assign dma_if.spm_wr[p] = 1'b0;
      assign dma_if.spm_rd[p] = 1'b0;
    end
  end
  assign dma_if.irq = u_dut.dma_irq_host;

  // Backup-word upsets (top_inject_if bk_*): the bits of bk_mask inverted in word bk_word of
  // backup set g (the recovery unit's word flops, {check, data}), 0.2 ns after a rising edge.
  for (genvar g = 0; g < NumCores / 2; g++) begin : gen_backup_upset
    always begin
      @(posedge clk_core);
      #0.2;
      if (inj.bk_req[g]) begin
        u_dut.u_recovery.gen_group[g].u_backup.words_q[inj.bk_word] ^= 39'(inj.bk_mask);
        inj.bk_cycle  = ctrl.cycle;
        inj.bk_req[g] = 1'b0;
        inj.bk_done   = 1'b1;
      end
    end
  end

  // The instruction kinds of a pipeline upset (top_inject_if): 0 writes a register and is no
  // load or access, 1 sends a data access, 2 is a store.
  function automatic bit pipe_fits(dl_core_backend_pkg::mem_instr_t m);
    case (inj.pipe_field)
      0: return m.writes_rd && (m.rd != 5'd0) && !m.access && !m.mem_load;
      1: return m.access;
      default: return m.access && m.mem_store;
    endcase
  endfunction

  initial begin
    top_tb_pkg::top_vifs::unit_if = uif;
    top_tb_pkg::top_dma_vifs::dma = dma_if;
    top_tb_pkg::top_vifs::ctrl = ctrl;
    top_tb_pkg::top_vifs::mst  = mst_axi;
    top_tb_pkg::top_vifs::slv  = slv_axi;
    top_tb_pkg::top_vifs::apb  = apb_bus;
    top_tb_pkg::top_group_base::inj = inj;
    // let every generate branch register its trace interface first
    #0.1;
    top_tb_pkg::top_run(Cfg);
  end

  // +trace_fetch: prints every fetch request and response of every core (debugging aid).
  bit trace_fetch;
  initial trace_fetch = $test$plusargs("trace_fetch");
  for (genvar c = 0; c < NumCores; c++) begin : gen_fetch_print
    always @(negedge clk_core) begin
      if (trace_fetch && ctrl.rst_n) begin
        if (ctrl.cycle % 500 == 0) begin
          $display("[%0d] core%0d fetch_en %b boot %h sleep %b wake %b clk_en %b", ctrl.cycle, c,
                   u_dut.ctrl_fetch_enable[c], u_dut.ctrl_boot_addr[c], u_dut.gen_slot[c].sleep,
                   u_dut.gen_slot[c].wake, u_dut.gen_slot[c].u_clock_gate.en_latched);
        end
        if (u_dut.fetch_req_valid[c]) begin
          $display("[%0d] core%0d fetch req %h ready %b kill %b", ctrl.cycle, c,
                   u_dut.fetch_req[c].addr, u_dut.fetch_req_ready[c], u_dut.fetch_kill[c]);
        end
        if (u_dut.fetch_rsp_valid[c]) begin
          $display("[%0d] core%0d fetch rsp %h err %b", ctrl.cycle, c, u_dut.fetch_rsp[c].data,
                   u_dut.fetch_rsp[c].err);
        end
        if (u_dut.l1_req_valid[c]) begin
          $display("[%0d] core%0d l1 req %h ready %b", ctrl.cycle, c, u_dut.l1_req[c].addr,
                   u_dut.l1_req_ready[c]);
        end
      end
    end
  end
  always @(negedge clk_fabric) begin
    if (trace_fetch && ctrl.rst_n) begin
      if (mst_req.ar_valid && mst_resp.ar_ready) begin
        $display("[fab] AR id %h addr %h len %0d", mst_req.ar.id, mst_req.ar.addr, mst_req.ar.len);
      end
      if (mst_resp.r_valid && mst_req.r_ready) begin
        $display("[fab] R id %h last %b resp %0d", mst_resp.r.id, mst_resp.r.last, mst_resp.r.resp);
      end
    end
  end

  // Reset starts released and falls shortly after time 0: flops with an asynchronous reset
  // react to the falling edge, whatever their random initial value.
  initial begin
    ctrl.rst_n     = 1'b1;
    ctrl.test_mode = 1'b0;
    ctrl.irq       = '0;
    #0.05;
    ctrl.rst_n = 1'b0;
  end
endmodule
