// top_unit_probe: connects top_unit_if uif to the event unit (u_dut.u_event) and the work
// queues (u_dut.u_wq) of dl_cluster and to the core slots; included in tb_top. A unit that the
// cluster does not instantiate (TOP_HAS_EVENT, TOP_HAS_WQ) leaves its signals 0.
localparam int unsigned UnitProbeSrcs = dl_pkg::MaxCores + 3;  // top_unit_if::MaxSrcs

assign uif.rst_core_n = u_dut.rst_core_n;

`ifdef TOP_HAS_EVENT
assign uif.req_valid[0] = u_dut.u_event.ev_req_valid_i;
assign uif.req_ready[0] = u_dut.u_event.ev_req_ready_o;
assign uif.req[0] = u_dut.u_event.ev_req_i;
assign uif.req_alias[0] = u_dut.u_event.ev_req_alias_i;
assign uif.rsp_valid[0] = u_dut.u_event.ev_rsp_valid_o;
assign uif.rsp_ready[0] = u_dut.u_event.ev_rsp_ready_i;
assign uif.rsp[0] = u_dut.u_event.ev_rsp_o;
assign uif.req_valid[1] = u_dut.u_event.ic_req_valid_i;
assign uif.req_ready[1] = u_dut.u_event.ic_req_ready_o;
assign uif.req[1] = u_dut.u_event.ic_req_i;
assign uif.req_alias[1] = u_dut.u_event.ic_req_alias_i;
assign uif.rsp_valid[1] = u_dut.u_event.ic_rsp_valid_o;
assign uif.rsp_ready[1] = u_dut.u_event.ic_rsp_ready_i;
assign uif.rsp[1] = u_dut.u_event.ic_rsp_o;
assign uif.event_park = UnitProbeSrcs'(u_dut.u_event.park_o);
assign uif.event_withdraw = UnitProbeSrcs'(u_dut.u_event.withdraw_i);
assign uif.irq_lines = 64'(u_dut.u_event.irq_i);
assign uif.core_helper = dl_pkg::MaxCores'(u_dut.u_event.core_helper_i);
assign uif.helper_irq = dl_pkg::MaxCores'(u_dut.u_event.helper_irq_i);
assign uif.recovery_irq = dl_pkg::MaxCores'(u_dut.u_event.sw_recovery_irq_i);
assign uif.event_pulses = (32'(u_dut.u_event.dma_event_i) << dl_pkg::EvLineDma0)
                        | (32'(u_dut.u_event.wq_event_i) << dl_pkg::EvLineWq0)
                        | (32'(u_dut.u_event.group_event_i) << dl_pkg::EvLineGroup0);
assign uif.event_irq_host = u_dut.u_event.irq_host_o;
for (genvar c = 0; c < dl_pkg::MaxCores; c++) begin : gen_unit_irq
  if (c < NumCores) begin : gen_core
    assign uif.core_irq[c] = u_dut.u_event.irq_o[c];
  end else begin : gen_absent
    assign uif.core_irq[c] = '0;
  end
end
`else
assign uif.req_valid[1:0] = '0;
assign uif.req_ready[1:0] = '0;
assign uif.req[1:0]       = '0;
assign uif.req_alias[1:0] = '0;
assign uif.rsp_valid[1:0] = '0;
assign uif.rsp_ready[1:0] = '0;
assign uif.rsp[1:0]       = '0;
assign uif.event_park     = '0;
assign uif.event_withdraw = '0;
assign uif.irq_lines      = '0;
assign uif.core_helper    = '0;
assign uif.helper_irq     = '0;
assign uif.recovery_irq   = '0;
assign uif.event_pulses   = '0;
assign uif.core_irq       = '0;
assign uif.event_irq_host = 1'b0;
`endif

`ifdef TOP_HAS_WQ
assign uif.req_valid[2]   = u_dut.u_wq.reg_req_valid_i;
assign uif.req_ready[2]   = u_dut.u_wq.reg_req_ready_o;
assign uif.req[2]         = u_dut.u_wq.reg_req_i;
assign uif.req_alias[2]   = u_dut.u_wq.reg_req_alias_i;
assign uif.rsp_valid[2]   = u_dut.u_wq.reg_rsp_valid_o;
assign uif.rsp_ready[2]   = u_dut.u_wq.reg_rsp_ready_i;
assign uif.rsp[2]         = u_dut.u_wq.reg_rsp_o;
assign uif.wq_park        = UnitProbeSrcs'(u_dut.u_wq.park_o);
assign uif.wq_withdraw    = UnitProbeSrcs'(u_dut.u_wq.withdraw_i);
assign uif.push_valid     = u_dut.u_wq.push_valid_i;
assign uif.push_ready     = u_dut.u_wq.push_ready_o;
assign uif.push           = u_dut.u_wq.push_i;
assign uif.push_rsp_valid = u_dut.u_wq.push_rsp_valid_o;
assign uif.push_rsp_err   = u_dut.u_wq.push_rsp_err_o;
assign uif.wq_event       = 8'(u_dut.u_wq.event_o);
assign uif.wq_irq_host    = u_dut.u_wq.irq_host_o;
`else
assign uif.req_valid[2]   = 1'b0;
assign uif.req_ready[2]   = 1'b0;
assign uif.req[2]         = '0;
assign uif.req_alias[2]   = 1'b0;
assign uif.rsp_valid[2]   = 1'b0;
assign uif.rsp_ready[2]   = 1'b0;
assign uif.rsp[2]         = '0;
assign uif.wq_park        = '0;
assign uif.wq_withdraw    = '0;
assign uif.push_valid     = 1'b0;
assign uif.push_ready     = 1'b0;
assign uif.push           = '0;
assign uif.push_rsp_valid = 1'b0;
assign uif.push_rsp_err   = 1'b0;
assign uif.wq_event       = '0;
assign uif.wq_irq_host    = 1'b0;
`endif

`ifdef TOP_HAS_EVENT
`ifdef TOP_HAS_WQ
assign uif.present = 1'b1;
assign uif.pages   = 16'h0038;
`else
assign uif.present = 1'b1;
assign uif.pages   = 16'h0018;
`endif
`else
`ifdef TOP_HAS_WQ
assign uif.present = 1'b1;
assign uif.pages   = 16'h0020;
`else
assign uif.present = 1'b0;
assign uif.pages   = 16'h0000;
`endif
`endif

for (genvar c = 0; c < dl_pkg::MaxCores; c++) begin : gen_unit_slot
  if (c < NumCores) begin : gen_core
    assign uif.slot_sleep[c]    = u_dut.gen_slot[c].sleep;
    assign uif.slot_wake[c]     = u_dut.gen_slot[c].wake;
    assign uif.slot_clock_en[c] = u_dut.core_in[c].clock_en;
    assign uif.fetch_valid[c]   = u_dut.fetch_req_valid[c];
  end else begin : gen_absent
    assign uif.slot_sleep[c]    = 1'b0;
    assign uif.slot_wake[c]     = 1'b0;
    assign uif.slot_clock_en[c] = 1'b0;
    assign uif.fetch_valid[c]   = 1'b0;
  end
end
