// dl_core_lsu: the MEM stage of dl_core. Sends the data request of the pair's load, store, AMO
// or LR/SC from the EX/MEM register, cancels it late in the grant cycle when the PMP check
// made in EX denies it (pmp_deny, registered), takes the multiplier's result, and loads the
// MEM/WB register.
// Request rules: the request leaves from a request register loaded with the next cycle's
// request; its valid passes hold_i / clear_i through one gate (no path from data_gnt_i or
// data_rsp_i to the request in its cycle). A scratchpad access answers one cycle after its
// grant, so scratchpad accesses may follow back to back; an access outside the scratchpad
// (fabric, peripherals) is blocking: sent only when no access is outstanding, and nothing is
// sent until its response. A granted access always moves to WB in the same edge.
// Grant timing: data_gnt_i arrives late; it only selects, as the last gate, between the values
// of mem_stall_o, the grant-wait event, the orphan flag and the request register's next value
// computed for both outcomes.
// Cancel: data_cancel_o in the grant cycle when the PMP denies the access or an older
// instruction traps (flush_i); a cancelled access whose instruction is flushed leaves an
// orphan response that is dropped, and no request leaves until it has arrived.
// Latency: one cycle (MEM/WB register).
module dl_core_lsu
  import dl_core_pkg::*;
  import dl_core_backend_pkg::*;
#(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload,
  parameter type data_req_t = dl_pkg::dl_data_req_t
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              clear_i,
  input  logic              hold_i,
  // EX/MEM register, its next value when EX advances, and the multiplier result
  input  mem_instr_t [ 1:0] mem_instr_i,
  input  mem_instr_t [ 1:0] ex_next_i,
  input  logic              ex_div_wait_i,     // EX holds for the divider
  input  logic       [31:0] mul_result_i,
  // control
  input  logic              wb_stall_i,
  input  logic              flush_i,
  output logic              mem_stall_o,
  // data port
  output logic              data_req_valid_o,
  output data_req_t         data_req_o,
  input  logic              data_gnt_i,
  output logic              data_cancel_o,
  input  logic              data_rsp_valid_i,
  // MEM/WB register
  output mem_instr_t [ 1:0] wb_instr_o,
  // performance event
  output logic              ev_grant_wait_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_lsu: invalid configuration");
  end

  mem_instr_t [1:0] wb_q;
  logic       [1:0] wb_valid_q;
  logic             orphan_q;

  // ---------------------------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------------------------

  logic             acc_sel;  // slot of the access
  logic       [1:0] acc_in_mem;
  // verilator lint_off UNUSEDSIGNAL
  mem_instr_t       acc;  // the request fields of the access
  // verilator lint_on UNUSEDSIGNAL
  assign acc_in_mem[0] = mem_instr_i[0].valid && mem_instr_i[0].access;
  // An access behind an older instruction of its pair that traps is not sent.
  assign acc_in_mem[1] = mem_instr_i[1].valid && mem_instr_i[1].access && !mem_instr_i[0].exc;
  assign acc_sel       = !acc_in_mem[0];
  assign acc           = mem_instr_i[acc_sel];

  logic need_send;
  logic granted;
  assign need_send = |acc_in_mem;

  // The request as a function of the MEM and WB state: an access in MEM, no orphan response
  // owed, no blocking access in WB, and a blocking access only with nothing sent in WB. The
  // payload is zero without a request, so that the copies of a group compare equal.
  typedef struct packed {
    logic      valid;
    data_req_t fields;
  } req_reg_t;

  function automatic req_reg_t request_of(input mem_instr_t [1:0] mi, input logic [1:0] wb_valid,
                                          input logic [1:0] wb_sent, input logic [1:0] wb_blocking,
                                          input logic orphan);
    req_reg_t       r;
    logic     [1:0] in_mem;
    logic           sel;
    logic           sent;
    logic           sent_blocking;
    in_mem[0]     = mi[0].valid && mi[0].access;
    in_mem[1]     = mi[1].valid && mi[1].access && !mi[0].exc;
    sel           = !in_mem[0];
    sent          = |(wb_valid & wb_sent);
    sent_blocking = |(wb_valid & wb_sent & wb_blocking);
    r             = '0;
    r.valid       = (|in_mem) && !orphan && !sent_blocking && !(mi[sel].blocking && sent);
    if (r.valid) begin
      r.fields.addr  = mi[sel].addr;
      r.fields.we    = mi[sel].mem_store;
      r.fields.be    = mi[sel].be;
      r.fields.wdata = mi[sel].wdata;
      r.fields.amo   = mi[sel].amo;
    end
    return r;
  endfunction

  // The request register: loaded with the request of the next cycle's MEM and WB state, so that
  // data_req_o comes straight from flip-flops and data_req_valid_o passes one AND with the
  // hold. The next state depends on the MEM stall, which depends on the late grant: it is
  // computed for both outcomes of the grant, and the grant selects last. A hold or clear
  // empties it for the next cycle (a hold ends only after a clear, which empties MEM).
  req_reg_t req_q;
  req_reg_t req_next;
  req_reg_t [1:0] req_d;  // 1: granted, 0: not granted
  logic [1:0] stall_if;  // the MEM stall for each outcome
  logic [1:0] orphan_if;  // the orphan flag after each outcome

  for (genvar k = 0; k < 2; k++) begin : gen_req_outcome
    mem_instr_t [1:0] mem_next;
    logic       [1:0] wb_valid_next;
    logic       [1:0] wb_sent_next;
    logic       [1:0] wb_blocking_next;
    always_comb begin
      for (int s = 0; s < 2; s++) begin
        // EX/MEM: loads from EX when EX advances, else holds
        mem_next[s] = (stall_if[k] || ex_div_wait_i) ? mem_instr_i[s] : ex_next_i[s];
        mem_next[s].valid = stall_if[k] ? mem_instr_i[s].valid :
                                          (!ex_div_wait_i && ex_next_i[s].valid);
        // MEM/WB: loads from MEM unless MEM stalls; empties when MEM stalls and WB does not
        wb_valid_next[s] = wb_stall_i ? wb_valid_q[s] : (!stall_if[k] && mem_instr_i[s].valid);
        wb_sent_next[s] = stall_if[k] ? wb_q[s].sent : acc_in_mem[s];
        wb_blocking_next[s] = stall_if[k] ? wb_q[s].blocking : mem_instr_i[s].blocking;
        if (clear_i || flush_i) begin
          mem_next[s].valid = 1'b0;
          wb_valid_next[s]  = 1'b0;
        end
      end
      req_d[k] = request_of(mem_next, wb_valid_next, wb_sent_next, wb_blocking_next, orphan_if[k]);
      if (hold_i || clear_i) req_d[k] = '0;
    end
  end

  dl_core_late_sel #(
    .T(req_reg_t)
  ) u_req_sel (
    .sel_i (data_gnt_i),
    .one_i (req_d[1]),
    .zero_i(req_d[0]),
    .y_o   (req_next)
  );

  // Control state: reset, so that the payload is zero out of reset as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req_next;
    end
  end

  // hold_i and clear_i come late (a few gates after the redundancy unit's registers); they
  // gate the request valid as its last gate, so that nothing leaves a held or cleared core.
  // The payload stays as registered in the first cycle of a hold or clear (zero from the next).
  // The port's gate drives the port only; the core's own uses have a copy (req_valid).
  logic req_valid;
  dl_core_late_gate #(
    .NumOff(2)
  ) u_req_gate (
    .off_i({hold_i, clear_i}),
    .d_i  (req_q.valid),
    .y_o  (data_req_valid_o)
  );
  assign req_valid  = req_q.valid && !hold_i && !clear_i;
  assign data_req_o = req_q.fields;
  assign granted    = req_valid && data_gnt_i;

  // The PMP result comes registered from EX, so the cancel is one gate behind the flush.
  assign data_cancel_o    = req_valid && (acc.pmp_deny || flush_i);

  // An access waits in MEM for its grant; everything behind it waits too. The grant is the
  // last select: MEM stalls, and the grant-wait event counts, for either outcome of the grant
  // computed from registers (and the hold) before it arrives.
  logic [1:0] stall_if_gnt;
  logic [1:0] stall_if_no_gnt;
  logic [1:0] stall_late;
  assign stall_if_gnt = {wb_stall_i || (need_send && !req_valid), need_send && !req_valid};
  assign stall_if_no_gnt = {wb_stall_i || need_send, need_send};
  assign stall_if = {stall_if_gnt[1], stall_if_no_gnt[1]};
  dl_core_late_sel #(
    .T(logic [1:0])
  ) u_stall_sel (
    .sel_i (data_gnt_i),
    .one_i (stall_if_gnt),
    .zero_i(stall_if_no_gnt),
    .y_o   (stall_late)
  );
  assign mem_stall_o     = stall_late[1];
  assign ev_grant_wait_o = stall_late[0];

  // A granted access whose instruction does not reach WB leaves a response to drop. The next
  // value for either outcome of the grant, the grant selecting last.
  logic orphan_if_gnt;
  logic orphan_if_no_gnt;
  logic orphan_d;
  assign orphan_if_no_gnt = !clear_i && !data_rsp_valid_i && orphan_q;
  assign orphan_if_gnt    = !clear_i && ((req_valid && flush_i) || orphan_if_no_gnt);
  assign orphan_if = {orphan_if_gnt, orphan_if_no_gnt};
  dl_core_late_sel u_orphan_sel (
    .sel_i (data_gnt_i),
    .one_i (orphan_if_gnt),
    .zero_i(orphan_if_no_gnt),
    .y_o   (orphan_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_q <= 1'b0;
    end else begin
      orphan_q <= orphan_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MEM/WB register
  // ---------------------------------------------------------------------------------------------

  mem_instr_t [1:0] wb_d;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      wb_d[s] = mem_instr_i[s];
      if (mem_instr_i[s].unit == UnitMul) begin
        wb_d[s].result = mul_result_i;
      end
      // The register loads only when MEM does not stall, and then an access in MEM is granted.
      wb_d[s].sent = acc_in_mem[s];
      if (acc_in_mem[s] && mem_instr_i[s].pmp_deny) begin
        wb_d[s].exc = 1'b1;
        wb_d[s].cause = mem_instr_i[s].mem_store ? CauseBits'(ExcStoreAccessFault) :
                                                   CauseBits'(ExcLoadAccessFault);
        wb_d[s].tval = mem_instr_i[s].addr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
    end else if (clear_i || flush_i) begin
      wb_valid_q <= '0;
    end else if (!wb_stall_i) begin
      wb_valid_q[0] <= !mem_stall_o && mem_instr_i[0].valid;
      wb_valid_q[1] <= !mem_stall_o && mem_instr_i[1].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!wb_stall_i && !mem_stall_o) begin
      wb_q <= wb_d;
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      wb_instr_o[s]       = wb_q[s];
      wb_instr_o[s].valid = wb_valid_q[s];
    end
  end

`ifndef SYNTHESIS
  // A granted access always reaches WB in the same edge unless it is flushed.
  a_granted_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted |-> !wb_stall_i);
  // MEM/WB loads an access as sent without looking at the grant: it loads only when granted.
  a_loaded_access_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mem_stall_o && need_send |-> granted);
  // The request register holds the request of the current state, or nothing after a hold.
  // It duplicates fields of EX/MEM: a fault-injection bench that upsets one copy (as a
  // single-event upset would) sets shadow_upset, and the equality check stands down for the
  // rest of the run.
  bit shadow_upset;
  initial shadow_upset = 1'b0;
  req_reg_t       req_now;
  logic           held_q;
  logic     [1:0] wb_sent_now;
  logic     [1:0] wb_blocking_now;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      wb_sent_now[s]     = wb_q[s].sent;
      wb_blocking_now[s] = wb_q[s].blocking;
    end
  end
  assign req_now = request_of(mem_instr_i, wb_valid_q, wb_sent_now, wb_blocking_now, orphan_q);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b1;
    end else begin
      held_q <= hold_i || clear_i;
    end
  end
  a_req_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni || shadow_upset)
      !held_q |-> (req_q == req_now));
  a_req_after_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> (req_q == '0));
  a_no_rsp_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_rsp_valid_i |-> orphan_q || (|(wb_valid_q & wb_sent_now)) || hold_i || clear_i);
`endif

endmodule
