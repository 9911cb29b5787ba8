// dl_core_issue: the ID/IS stage of dl_core. Decodes the two instructions that the front end
// offers, checks the pairing rules and the interlocks against EX and MEM, reads the register
// file (with a bypass of this cycle's WB writes), checks the PC against the PMP (execute) and the
// execute triggers, decodes the ALU operation into its one-hot controls (alu_decode, so that EX
// has no operation decode) and loads the ID/EX register.
// Interlocks: a consumer waits while its producer is a load, AMO, LR/SC, CSR instruction or
// multiply in EX; and while its producer is a CSR instruction or a byte/halfword load in MEM,
// or a word load (lw, AMO, LR/SC) in MEM unless the consumer reads it as an ALU or multiplier
// operand or as store data (those take the response word forwarded from WB unaligned:
// one-cycle load-use; all other consumers wait one more cycle and read the aligned value
// through the register-file bypass).
// Pairing: slot 1 issues with slot 0 unless either issues alone (decoded_t.single_issue, fetch
// error), both use the load/store unit, both are branches, both are multiply/divide, slot 1 is a
// divide, or slot 1 reads slot 0's rd.
// Latency: one cycle (ID/EX register). Handshake: issue_o offers the slots to be consumed at the
// clock edge; they are consumed unless ex_stall_i is high (the front end applies the stall
// itself). issue_o depends on neither the stall nor the flush inputs, so the late stall (it
// comes from the scratchpad grant) selects at the registers only: the ID/EX register, and the
// front end's fetch buffer state, choose between their next values for stall and no stall.
module dl_core_issue
  import dl_core_pkg::*;
  import dl_core_backend_pkg::*;
#(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,
  // front end
  input fe_instr_t [1:0] fe_instr_i,
  output logic [1:0] issue_o,  // offered: consumed unless ex_stall_i
  // control
  input logic issue_allow_i,  // no global block
  input logic single_only_i,  // single step
  input logic ex_stall_i,  // ID/EX holds
  input logic flush_i,  // WB trap or redirect
  input logic ex_kill_i,  // EX mispredicts (applies when EX advances)
  input logic serialize_busy_i,  // MEM or WB serializes
  // forwarded operands of the instructions in EX (refresh while EX holds)
  input logic [1:0][31:0] ex_fwd_a_i,
  input logic [1:0][31:0] ex_fwd_b_i,
  // MEM stage, for the interlocks
  input mem_instr_t [1:0] mem_instr_i,
  // register file read ports 0..3 (slot 0 rs1, rs2, slot 1 rs1, rs2) and WB bypass
  output logic [3:0][4:0] rf_raddr_o,
  input logic [3:0][31:0] rf_rdata_i,
  input logic [1:0] wb_we_i,
  input logic [1:0][4:0] wb_waddr_i,
  input logic [1:0][31:0] wb_wdata_i,
  // PMP (execute) and execute triggers
  input dl_pkg::dl_priv_e priv_i,
  input logic [dl_pkg::MaxPmpRegions-1:0][7:0] pmpcfg_i,
  input logic [dl_pkg::MaxPmpRegions-1:0][31:0] pmpaddr_i,
  input logic [1:0] trig_exec_hit_i,
  input logic [1:0] trig_exec_debug_i,
  // ID/EX register
  output ex_instr_t [1:0] ex_instr_o,
  // performance events
  output logic ev_load_use_o,
  output logic ev_fetch_miss_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_issue: invalid configuration");
  end

  localparam logic [4:0] RegZero = 5'd0;

  decoded_t  [1:0] dec;
  logic      [1:0] pmp_allow;
  logic      [1:0] pmp_allow_second;
  logic      [1:0] fetch_fault;
  logic      [1:0] fault_second;  // only the last halfword faults: mtval is its address
  ex_instr_t [1:0] id_instr;
  ex_instr_t [1:0] ex_q;
  logic      [1:0] ex_valid_q;

  for (genvar s = 0; s < 2; s++) begin : gen_slot
    dl_core_decoder u_decoder (
      .instr_i     (fe_instr_i[s].instr),
      .compressed_i(fe_instr_i[s].compressed),
      .dec_o       (dec[s])
    );

    // The granules are four bytes (G = 0). The halfword at the PC and the last halfword (its
    // address comes from the fetch buffer's block registers, no adder in front of the check)
    // are checked apart: they lie in different granules when a 32-bit instruction straddles
    // one, and both checks agree otherwise.
    dl_core_pmp #(
      .Cfg(Cfg)
    ) u_pmp_fetch (
      .pmpcfg_i (pmpcfg_i),
      .pmpaddr_i(pmpaddr_i),
      .priv_i   (priv_i),
      .addr_i   (fe_instr_i[s].pc),
      .size_i   (SizeHalf),
      .read_i   (1'b0),
      .write_i  (1'b0),
      .exec_i   (1'b1),
      .allow_o  (pmp_allow[s])
    );

    dl_core_pmp #(
      .Cfg(Cfg)
    ) u_pmp_fetch_second (
      .pmpcfg_i (pmpcfg_i),
      .pmpaddr_i(pmpaddr_i),
      .priv_i   (priv_i),
      .addr_i   ({fe_instr_i[s].pc_second, 1'b0}),
      .size_i   (SizeHalf),
      .read_i   (1'b0),
      .write_i  (1'b0),
      .exec_i   (1'b1),
      .allow_o  (pmp_allow_second[s])
    );
  end

  // A fetch error or a PMP denial of either half. The first half's fault takes precedence for
  // mtval (the PC), as the first halfword is fetched first.
  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      logic first_bad;
      first_bad       = (fe_instr_i[s].fetch_err && !fe_instr_i[s].err_second) || !pmp_allow[s];
      fetch_fault[s]  = fe_instr_i[s].fetch_err || !pmp_allow[s] || !pmp_allow_second[s];
      fault_second[s] = !first_bad;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Interlocks
  // ---------------------------------------------------------------------------------------------

  // A producer whose value is not ready for an EX-stage consumer in the next cycle. EX forwards
  // only the unaligned response word (no byte select or sign extension behind the response
  // port), so a byte or halfword load in MEM holds every consumer like a CSR instruction.
  logic [1:0] ex_late;
  logic [1:0] mem_late;
  logic [1:0] mem_load;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic mem_word;
      mem_word = (mem_instr_i[s].mem_size == SizeWord) || (mem_instr_i[s].amo != dl_pkg::AmoNone);
      ex_late[s]  = ex_valid_q[s] && ex_q[s].dec.writes_rd &&
                    ((ex_q[s].dec.unit == UnitMul) || (ex_q[s].dec.unit == UnitCsr) ||
                     ((ex_q[s].dec.unit == UnitLsu) && ex_q[s].dec.mem_load));
      mem_late[s]  = mem_instr_i[s].valid && mem_instr_i[s].writes_rd &&
                    ((mem_instr_i[s].unit == UnitCsr) ||
                     (mem_instr_i[s].mem_load && !mem_word));
      mem_load[s] = mem_instr_i[s].valid && mem_instr_i[s].writes_rd && mem_instr_i[s].mem_load &&
                    mem_word;
    end
  end

  // fast: the operand accepts a word load's data forwarded from WB
  function automatic logic late_match(input logic [4:0] r, input logic fast, input logic [1:0] exl,
                                      input logic [1:0] memlate, input logic [1:0] meml,
                                      input ex_instr_t [1:0] exi, input mem_instr_t [1:0] memi);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < 2; s++) begin
      hit |= exl[s] && (exi[s].dec.rd == r);
      hit |= (memlate[s] || (meml[s] && !fast)) && (memi[s].rd == r);
    end
    return hit && (r != RegZero);
  endfunction

  logic [1:0] hazard;
  logic [1:0] fast_a;
  logic [1:0] fast_b;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      fast_a[s] = (dec[s].unit == UnitAlu) || (dec[s].unit == UnitMul);
      fast_b[s] = fast_a[s] || ((dec[s].unit == UnitLsu) && (dec[s].amo == dl_pkg::AmoNone));
      hazard[s] = (dec[s].uses_rs1 && late_match(dec[s].rs1, fast_a[s], ex_late, mem_late, mem_load,
                                                 ex_q, mem_instr_i)) ||
        (dec[s].uses_rs2 &&
         late_match(dec[s].rs2, fast_b[s], ex_late, mem_late, mem_load, ex_q, mem_instr_i));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pairing and issue
  // ---------------------------------------------------------------------------------------------

  logic ex_serialize;
  assign ex_serialize = (ex_valid_q[0] && ex_q[0].serialize) ||
                        (ex_valid_q[1] && ex_q[1].serialize);

  // Without the stall: the stall arrives late and only selects at the registers.
  logic can_issue;
  assign can_issue = issue_allow_i && !ex_serialize && !serialize_busy_i;

  logic pairable;
  always_comb begin
    pairable = 1'b1;
    if (dec[0].single_issue || dec[1].single_issue) pairable = 1'b0;
    if (fetch_fault[0] || fetch_fault[1]) pairable = 1'b0;
    if ((dec[0].unit == UnitLsu) && (dec[1].unit == UnitLsu)) pairable = 1'b0;
    if ((dec[0].unit == UnitBr) && (dec[1].unit == UnitBr)) pairable = 1'b0;
    if (((dec[0].unit == UnitMul) || (dec[0].unit == UnitDiv)) &&
        ((dec[1].unit == UnitMul) || (dec[1].unit == UnitDiv))) begin
      pairable = 1'b0;
    end
    if (dec[1].unit == UnitDiv) pairable = 1'b0;
    if ((dec[0].unit == UnitSys) || (dec[0].unit == UnitCsr)) pairable = 1'b0;
    if (dec[0].writes_rd &&
        ((dec[1].uses_rs1 && (dec[1].rs1 == dec[0].rd)) ||
         (dec[1].uses_rs2 && (dec[1].rs2 == dec[0].rd)))) begin
      pairable = 1'b0;
    end
  end

  logic issue0;
  logic issue1;
  assign issue0 = can_issue && fe_instr_i[0].valid && !hazard[0];
  assign issue1 = issue0 && fe_instr_i[1].valid && pairable && !hazard[1] && !single_only_i;
  assign issue_o = {issue1, issue0};

  assign ev_load_use_o = issue_allow_i && !ex_stall_i && fe_instr_i[0].valid && hazard[0];
  assign ev_fetch_miss_o = can_issue && !ex_stall_i && !fe_instr_i[0].valid;

  // ---------------------------------------------------------------------------------------------
  // Register read with bypass of this cycle's WB writes (write port 1 is younger)
  // ---------------------------------------------------------------------------------------------

  assign rf_raddr_o[0] = dec[0].rs1;
  assign rf_raddr_o[1] = dec[0].rs2;
  assign rf_raddr_o[2] = dec[1].rs1;
  assign rf_raddr_o[3] = dec[1].rs2;

  logic [3:0][31:0] rf_value;
  always_comb begin
    for (int p = 0; p < 4; p++) begin
      rf_value[p] = rf_rdata_i[p];
      if (wb_we_i[0] && (wb_waddr_i[0] == rf_raddr_o[p]) && (rf_raddr_o[p] != RegZero)) begin
        rf_value[p] = wb_wdata_i[0];
      end
      if (wb_we_i[1] && (wb_waddr_i[1] == rf_raddr_o[p]) && (rf_raddr_o[p] != RegZero)) begin
        rf_value[p] = wb_wdata_i[1];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ID-stage exceptions, in priority order: execute trigger, instruction access fault (fetch
  // error, PMP), illegal instruction
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      id_instr[s]             = '0;
      id_instr[s].valid       = 1'b1;
      id_instr[s].pc          = fe_instr_i[s].pc;
      id_instr[s].raw         = fe_instr_i[s].raw;
      id_instr[s].compressed  = fe_instr_i[s].compressed;
      id_instr[s].dec         = dec[s];
      id_instr[s].alu         = alu_decode(dec[s].alu_op);
      id_instr[s].pred_taken  = fe_instr_i[s].pred_taken;
      id_instr[s].pred_target = fe_instr_i[s].pred_target;
      id_instr[s].ghr         = fe_instr_i[s].ghr;
      id_instr[s].op_a        = rf_value[2*s];
      id_instr[s].op_b        = rf_value[2*s+1];
      if (trig_exec_hit_i[s]) begin
        id_instr[s].exc = 1'b1;
        id_instr[s].exc_debug = trig_exec_debug_i[s];
        id_instr[s].cause     = trig_exec_debug_i[s] ? CauseBits'(DbgCauseTrigger) :
                                                       CauseBits'(ExcBreakpoint);
        id_instr[s].tval = fe_instr_i[s].pc;
      end else if (fetch_fault[s]) begin
        id_instr[s].exc   = 1'b1;
        id_instr[s].cause = CauseBits'(ExcInstrAccessFault);
        id_instr[s].tval  = fault_second[s] ? {fe_instr_i[s].pc_second, 1'b0} : fe_instr_i[s].pc;
      end else if (dec[s].illegal) begin
        id_instr[s].exc   = 1'b1;
        id_instr[s].cause = CauseBits'(ExcIllegalInstr);
        id_instr[s].tval  = fe_instr_i[s].raw;
      end
      // An instruction that traps anyway lets nothing younger issue behind it.
      id_instr[s].serialize = (dec[s].unit == UnitSys) || (dec[s].unit == UnitCsr) ||
                              id_instr[s].exc;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ID/EX register: valid bits reset, payload with enables. The next value is computed for both
  // outcomes of the stall, from registers; ex_stall_i (late: it comes from the scratchpad
  // grant) selects between them as the last gate in front of the register.
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [1:0]      valid;
    ex_instr_t [1:0] instr;
  } ex_reg_t;

  ex_reg_t ex_if_run;  // EX advances: the issued instructions enter
  ex_reg_t ex_if_stall;  // EX holds: its operands are refreshed with the forwarded values
  ex_reg_t ex_d;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      ex_if_run.instr[s]        = issue_o[s] ? id_instr[s] : ex_q[s];
      ex_if_stall.instr[s]      = ex_q[s];
      ex_if_stall.instr[s].op_a = ex_fwd_a_i[s];
      ex_if_stall.instr[s].op_b = ex_fwd_b_i[s];
    end
    // ex_kill_i: the instruction in EX mispredicts (applies when EX advances)
    ex_if_run.valid   = {issue1 && !ex_kill_i, issue0 && !ex_kill_i};
    ex_if_stall.valid = ex_valid_q;
    if (clear_i || flush_i) begin
      ex_if_run.valid   = '0;
      ex_if_stall.valid = '0;
    end
  end

  dl_core_late_sel #(
    .T(ex_reg_t)
  ) u_ex_sel (
    .sel_i (ex_stall_i),
    .one_i (ex_if_stall),
    .zero_i(ex_if_run),
    .y_o   (ex_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= '0;
    end else begin
      ex_valid_q <= ex_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    ex_q <= ex_d.instr;
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      ex_instr_o[s]       = ex_q[s];
      ex_instr_o[s].valid = ex_valid_q[s];
    end
  end

`ifndef SYNTHESIS
  a_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o[1] |-> issue_o[0]);
  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fe_instr_i[1].valid |-> fe_instr_i[0].valid);
`endif

endmodule
