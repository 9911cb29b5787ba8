// dl_core_ex: the EX stage of dl_core. Forwards operands from MEM and WB of both slots, runs the
// two ALUs, the two branch units and the address generation, starts the multiplier (stage 1)
// and the iterative divider, resolves predictions, finds the EX-stage exceptions (ecall,
// ebreak, mret in U mode, dret, load/store triggers, misaligned and hole accesses), checks the
// access against the PMP (the result rides in the EX/MEM register as pmp_deny, so that MEM only
// gates its cancel with it) and loads the EX/MEM register.
// Forwarding priority: MEM slot 1, MEM slot 0, WB slot 1, WB slot 0, then the ID/EX value.
// Load data enters as the unaligned response word of a word load in WB (one-cycle load-use)
// through a last 2:1 select, and only into the ALU and multiplier operands and the store data;
// byte and halfword loads, address generation, branches, the divider and CSR operands never see
// it (the issue stage interlocks them one cycle more), so the response path is one select.
// CSR read values are never forwarded.
// Mispredict: resolved when EX advances; redirect_o and the predictor update leave from
// registers in the next cycle (bp_update_o in the same cycle as the redirect). A slot-0
// mispredict kills slot 1; ex_kill_o clears what ID loads into ID/EX in the same edge (it is
// the mispredict without the stall; it matters only when EX advances).
// The divider accepts only slot 0 and holds EX until its result is registered.
// Latency: one cycle (EX/MEM register).
module dl_core_ex
  import dl_core_pkg::*;
  import dl_core_backend_pkg::*;
#(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          clear_i,
  // ID/EX register
  input  ex_instr_t        [ 1:0]       ex_instr_i,
  // later stages, for forwarding
  input  mem_instr_t       [ 1:0]       wb_instr_i,
  input  logic             [31:0]       rsp_rdata_i,       // data response of the WB access
  // control
  input  logic                          mem_stall_i,
  input  logic                          flush_i,           // WB trap or redirect
  output logic                          ex_stall_o,
  output logic                          ex_kill_o,         // mispredict if EX advances
  output logic             [ 1:0][31:0] fwd_a_o,
  output logic             [ 1:0][31:0] fwd_b_o,
  // privilege and debug configuration for the system instructions
  input  dl_pkg::dl_priv_e              priv_i,
  input  logic                          ebreakm_i,
  input  logic                          ebreaku_i,
  // PMP state and the data privilege (MPRV applied); CSR writes serialize the pipeline, so
  // they never change under an access between EX and its grant
  input  dl_pkg::dl_priv_e              data_priv_i,
  input  pmp_cfg_t                      pmpcfg_i,
  input  pmp_addr_t                     pmpaddr_i,
  // load/store trigger check of this cycle's access
  output logic             [31:0]       trig_addr_o,
  output logic                          trig_load_o,
  output logic                          trig_store_o,
  input  logic                          trig_hit_i,
  input  logic                          trig_debug_i,
  // multiplier result for the instruction in MEM
  output logic             [31:0]       mul_result_o,
  // EX/MEM register, and its next value when EX advances (the MEM stage's request register
  // is loaded from it)
  output mem_instr_t       [ 1:0]       mem_instr_o,
  output mem_instr_t       [ 1:0]       mem_next_o,
  output logic                          div_wait_o,
  // to the front end
  output logic                          redirect_valid_o,  // registered mispredict
  output logic             [31:0]       redirect_pc_o,
  output bp_update_t                    bp_update_o,
  // performance events
  output logic                          ev_divider_o,
  output logic                          ev_mispredict_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_ex: invalid configuration");
  end

  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegT0 = 5'd5;

  mem_instr_t [1:0] mem_q;
  logic       [1:0] mem_valid_q;
  logic             ex_advance;

  // ---------------------------------------------------------------------------------------------
  // Forwarding
  // ---------------------------------------------------------------------------------------------

  // A MEM-stage value is ready unless it comes from a load, a CSR read or the multiplier; a
  // WB-stage value unless it comes from a load (forwarded separately) or a CSR read.
  logic       [1:0] mem_fwd_ok;
  logic       [1:0] wb_fwd_ok;
  logic       [1:0] wb_load;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      mem_fwd_ok[s] = mem_valid_q[s] && mem_q[s].writes_rd && !mem_q[s].mem_load &&
                      (mem_q[s].unit != UnitCsr) && (mem_q[s].unit != UnitMul);
      wb_fwd_ok[s]  = wb_instr_i[s].valid && wb_instr_i[s].writes_rd &&
                      !wb_instr_i[s].mem_load && (wb_instr_i[s].unit != UnitCsr);
      wb_load[s] = wb_instr_i[s].valid && wb_instr_i[s].writes_rd && wb_instr_i[s].mem_load;
    end
  end

  // Returns {the youngest producer is the WB load, value from every other source}.
  function automatic logic [32:0] forward(input logic [4:0] r, input logic [31:0] value,
                                          input logic [1:0] memok, input mem_instr_t [1:0] memi,
                                          input logic [1:0] wbok, input logic [1:0] wbld,
                                          input mem_instr_t [1:0] wbi);
    logic [31:0] res;
    logic        ld;
    res = value;
    ld  = 1'b0;
    if (r != RegZero) begin
      for (int s = 0; s < 2; s++) begin
        if (wbok[s] && (wbi[s].rd == r)) begin
          res = wbi[s].result;
          ld  = 1'b0;
        end
        if (wbld[s] && (wbi[s].rd == r)) ld = 1'b1;
      end
      for (int s = 0; s < 2; s++) begin
        if (memok[s] && (memi[s].rd == r)) begin
          res = memi[s].result;
          ld  = 1'b0;
        end
      end
    end
    return {ld, res};
  endfunction

  // A word load's value is the response word as it is (lw, AMO, LR, SC: no alignment or
  // extension), so the late response passes only the 2:1 select below. The issue stage holds
  // every consumer of a byte or halfword load until that load has left WB.
  logic [31:0] load_data;
  assign load_data = rsp_rdata_i;

  // opa/opb: without load data (branches, address generation, divider, CSR operand);
  // opa_fast/opb_fast: with it (ALU, multiplier, store data).
  logic [1:0][31:0] opa;
  logic [1:0][31:0] opb;
  logic [1:0][31:0] opa_fast;
  logic [1:0][31:0] opb_fast;
  logic [1:0]       load_fwd_a;  // the youngest producer of rs1 / rs2 is the load in WB
  logic [1:0]       load_fwd_b;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [32:0] fa;
      logic [32:0] fb;
      fa = forward(ex_instr_i[s].dec.rs1, ex_instr_i[s].op_a, mem_fwd_ok, mem_q, wb_fwd_ok, wb_load,
                   wb_instr_i);
      fb = forward(ex_instr_i[s].dec.rs2, ex_instr_i[s].op_b, mem_fwd_ok, mem_q, wb_fwd_ok, wb_load,
                   wb_instr_i);
      load_fwd_a[s] = fa[32];
      load_fwd_b[s] = fb[32];
      opa[s] = fa[31:0];
      opb[s] = fb[31:0];
      opa_fast[s] = fa[32] ? load_data : fa[31:0];
      opb_fast[s] = fb[32] ? load_data : fb[31:0];
    end
  end
  assign fwd_a_o = opa_fast;
  assign fwd_b_o = opb_fast;

  // ---------------------------------------------------------------------------------------------
  // ALUs, branch units, address generation
  // ---------------------------------------------------------------------------------------------

  logic [1:0][31:0] alu_a;
  logic [1:0][31:0] alu_b;
  logic [1:0][31:0] alu_result;
  logic [1:0]       br_taken;
  logic [1:0][31:0] br_target;
  logic [1:0][31:0] br_link;
  logic [1:0][31:0] agu;
  logic [1:0]       is_branch;
  logic [1:0][31:0] next_pc;
  logic [1:0][31:0] pred_next;
  logic [1:0]       mispredict;
  logic [1:0]       live;  // valid, no exception known in ID

  for (genvar s = 0; s < 2; s++) begin : gen_slot
    always_comb begin
      case (ex_instr_i[s].dec.opa_sel)
        OpaPc:   alu_a[s] = ex_instr_i[s].pc;
        OpaZero: alu_a[s] = '0;
        default: alu_a[s] = opa_fast[s];
      endcase
      alu_b[s] = (ex_instr_i[s].dec.opb_sel == OpbImm) ? ex_instr_i[s].dec.imm : opb_fast[s];
    end

    dl_core_alu u_alu (
      .ctrl_i  (ex_instr_i[s].alu),
      .a_i     (alu_a[s]),
      .b_i     (alu_b[s]),
      .result_o(alu_result[s])
    );

    dl_core_branch u_branch (
      .op_i        (ex_instr_i[s].dec.br_op),
      .rs1_i       (opa[s]),
      .rs2_i       (opb[s]),
      .pc_i        (ex_instr_i[s].pc),
      .imm_i       (ex_instr_i[s].dec.imm),
      .compressed_i(ex_instr_i[s].compressed),
      .taken_o     (br_taken[s]),
      .target_o    (br_target[s]),
      .link_o      (br_link[s])
    );

    assign agu[s]        = opa[s] + ex_instr_i[s].dec.imm;
    assign live[s]       = ex_instr_i[s].valid && !ex_instr_i[s].exc;
    assign is_branch[s]  = (ex_instr_i[s].dec.unit == UnitBr);
    // target_o is pc + length for a branch not taken
    assign next_pc[s]    = is_branch[s] ? br_target[s] : br_link[s];
    assign pred_next[s]  = ex_instr_i[s].pred_taken ? ex_instr_i[s].pred_target : br_link[s];
    assign mispredict[s] = live[s] && (next_pc[s] != pred_next[s]);
  end

  // ---------------------------------------------------------------------------------------------
  // Divider: slot 0 only; EX holds until the result is registered
  // ---------------------------------------------------------------------------------------------

  logic        div_in_ex;
  logic        div_started_q;
  logic        div_done_q;
  logic [31:0] div_result_q;
  logic        div_busy;
  logic        div_done;
  logic [31:0] div_result;
  logic        div_start;
  logic        div_wait;

  assign div_in_ex = live[0] && (ex_instr_i[0].dec.unit == UnitDiv);
  assign div_start = div_in_ex && !div_started_q && !flush_i && !clear_i;
  assign div_wait  = div_in_ex && !div_done_q;

  dl_core_div u_div (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (div_start),
    .op_i    (ex_instr_i[0].dec.md_op),
    .a_i     (opa[0]),
    .b_i     (opb[0]),
    .kill_i  (flush_i || clear_i),
    .busy_o  (div_busy),
    .done_o  (div_done),
    .result_o(div_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_started_q <= 1'b0;
      div_done_q    <= 1'b0;
    end else if (clear_i || flush_i || ex_advance) begin
      div_started_q <= 1'b0;
      div_done_q    <= 1'b0;
    end else begin
      if (div_start) div_started_q <= 1'b1;
      if (div_done && (div_started_q || div_start)) div_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_done) begin
      div_result_q <= div_result;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Multiplier stage 1 (either slot; at most one multiply per pair)
  // ---------------------------------------------------------------------------------------------

  logic       mul_sel;  // slot of the multiply
  logic [1:0] mul_in_ex;
  assign mul_in_ex[0] = live[0] && (ex_instr_i[0].dec.unit == UnitMul);
  assign mul_in_ex[1] = live[1] && (ex_instr_i[1].dec.unit == UnitMul);
  assign mul_sel      = !mul_in_ex[0];

  logic mul_valid_unused;
  dl_core_mul u_mul (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ex_valid_i  (|mul_in_ex),
    .ex_op_i     (ex_instr_i[mul_sel].dec.md_op),
    .ex_a_i      (opa_fast[mul_sel]),
    .ex_b_i      (opb_fast[mul_sel]),
    .ex_advance_i(ex_advance),
    .mem_result_o(mul_result_o),
    .mem_valid_o (mul_valid_unused),
    .flush_i     (flush_i || clear_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Stall, kill, redirect
  // ---------------------------------------------------------------------------------------------

  assign ex_stall_o = mem_stall_i || div_wait;
  assign ex_advance = !ex_stall_o;

  logic [1:0] slot_valid;  // enters MEM
  assign slot_valid[0] = ex_instr_i[0].valid;
  assign slot_valid[1] = ex_instr_i[1].valid && !mispredict[0];

  logic        redirect;
  logic [31:0] redirect_pc;
  logic        redirect_slot;
  assign redirect_slot = !mispredict[0];
  // ex_kill_o is the mispredict without the stall: the issue stage applies it only when EX
  // advances, so the late stall stays the last select of the ID/EX register.
  logic mispredict_pair;
  assign mispredict_pair = !flush_i && (mispredict[0] || (slot_valid[1] && mispredict[1]));
  assign redirect = ex_advance && mispredict_pair;
  assign redirect_pc = next_pc[redirect_slot];
  assign ex_kill_o = mispredict_pair;

  // Predictor update for the branch of the pair, or for a predicted-taken non-branch.
  logic             upd_slot;
  logic       [1:0] upd_cand;
  bp_update_t       upd;
  assign upd_cand[0] = live[0] && (is_branch[0] || ex_instr_i[0].pred_taken);
  assign upd_cand[1] = live[1] && slot_valid[1] && (is_branch[1] || ex_instr_i[1].pred_taken);
  // Slot 0 first; a pair holds at most one branch, and a mispredicted slot 0 kills slot 1.
  assign upd_slot = !upd_cand[0];

  always_comb begin
    upd = '0;
    upd.valid = ex_advance && !flush_i && (|upd_cand);
    upd.pc = ex_instr_i[upd_slot].pc;
    upd.compressed = ex_instr_i[upd_slot].compressed;
    upd.is_cond    = is_branch[upd_slot] && (ex_instr_i[upd_slot].dec.br_op != BrJal) &&
                     (ex_instr_i[upd_slot].dec.br_op != BrJalr);
    upd.is_call    = is_branch[upd_slot] && ex_instr_i[upd_slot].dec.writes_rd &&
                     ((ex_instr_i[upd_slot].dec.br_op == BrJal) ||
                      (ex_instr_i[upd_slot].dec.br_op == BrJalr)) &&
                     ((ex_instr_i[upd_slot].dec.rd == RegRa) ||
                      (ex_instr_i[upd_slot].dec.rd == RegT0));
    upd.is_ret     = is_branch[upd_slot] && (ex_instr_i[upd_slot].dec.br_op == BrJalr) &&
                     ((ex_instr_i[upd_slot].dec.rs1 == RegRa) ||
                      (ex_instr_i[upd_slot].dec.rs1 == RegT0)) &&
                     (ex_instr_i[upd_slot].dec.rd != ex_instr_i[upd_slot].dec.rs1);
    upd.taken = is_branch[upd_slot] && br_taken[upd_slot];
    upd.target = br_target[upd_slot];
    upd.mispredict = mispredict[upd_slot];
    upd.ghr = ex_instr_i[upd_slot].ghr;
  end

  logic              redirect_q;
  logic       [31:0] redirect_pc_q;
  logic              upd_valid_q;
  bp_update_t        upd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_q  <= 1'b0;
      upd_valid_q <= 1'b0;
    end else if (clear_i) begin
      redirect_q  <= 1'b0;
      upd_valid_q <= 1'b0;
    end else begin
      redirect_q  <= redirect;
      upd_valid_q <= upd.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (redirect) redirect_pc_q <= redirect_pc;
    if (upd.valid) upd_q <= upd;
  end

  assign redirect_valid_o = redirect_q;
  assign redirect_pc_o    = redirect_pc_q;
  always_comb begin
    bp_update_o       = upd_valid_q ? upd_q : '0;
    bp_update_o.valid = upd_valid_q;
  end

  assign ev_divider_o    = div_wait;
  assign ev_mispredict_o = redirect;

  // ---------------------------------------------------------------------------------------------
  // EX-stage exceptions and the EX/MEM payload
  // ---------------------------------------------------------------------------------------------

  logic       lsu_sel;  // slot of the load/store unit instruction
  logic [1:0] lsu_in_ex;
  assign lsu_in_ex[0] = live[0] && (ex_instr_i[0].dec.unit == UnitLsu);
  assign lsu_in_ex[1] = live[1] && (ex_instr_i[1].dec.unit == UnitLsu);
  assign lsu_sel      = !lsu_in_ex[0];

  assign trig_addr_o  = agu[lsu_sel];

  logic pmp_allow;
  dl_core_pmp #(
    .Cfg(Cfg)
  ) u_pmp_data (
    .pmpcfg_i (pmpcfg_i),
    .pmpaddr_i(pmpaddr_i),
    .priv_i   (data_priv_i),
    .addr_i   (agu[lsu_sel]),
    .size_i   (ex_instr_i[lsu_sel].dec.mem_size),
    .read_i   (ex_instr_i[lsu_sel].dec.mem_load),
    .write_i  (ex_instr_i[lsu_sel].dec.mem_store),
    .exec_i   (1'b0),
    .allow_o  (pmp_allow)
  );
  assign trig_load_o  = (|lsu_in_ex) && ex_instr_i[lsu_sel].dec.mem_load;
  assign trig_store_o = (|lsu_in_ex) && ex_instr_i[lsu_sel].dec.mem_store;

  function automatic logic [3:0] byte_enable(input mem_size_e size, input logic [1:0] offset);
    logic [3:0] mask;
    case (size)
      SizeByte: mask = 4'b0001;
      SizeHalf: mask = 4'b0011;
      default:  mask = 4'b1111;
    endcase
    return mask << offset;
  endfunction

  mem_instr_t [1:0] mem_d;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      // verilator lint_off UNUSEDSIGNAL
      decoded_t        d;  // the fields that EX uses
      // verilator lint_on UNUSEDSIGNAL
      logic            misaligned;
      logic            hole;
      logic            store_like;
      logic     [31:0] store_data;
      d = ex_instr_i[s].dec;
      store_like = d.mem_store;
      misaligned = ((d.mem_size == SizeHalf) && agu[s][0]) ||
                   ((d.mem_size == SizeWord) && (agu[s][1:0] != 2'b00));
      hole = (dl_pkg::dl_decode_region(Cfg, agu[s]) == dl_pkg::RegionHole);
      case (d.mem_size)
        SizeByte: store_data = {24'd0, opb_fast[s][7:0]};
        SizeHalf: store_data = {16'd0, opb_fast[s][15:0]};
        default:  store_data = opb_fast[s];
      endcase

      mem_d[s]              = '0;
      mem_d[s].valid        = slot_valid[s];
      mem_d[s].pc           = ex_instr_i[s].pc;
      mem_d[s].raw          = ex_instr_i[s].raw;
      mem_d[s].compressed   = ex_instr_i[s].compressed;
      mem_d[s].next_pc      = next_pc[s];
      mem_d[s].writes_rd    = d.writes_rd;
      mem_d[s].rd           = d.rd;
      mem_d[s].unit         = d.unit;
      mem_d[s].sys_op       = d.sys_op;
      mem_d[s].serialize    = ex_instr_i[s].serialize;
      mem_d[s].mem_load     = (d.unit == UnitLsu) && d.mem_load;
      mem_d[s].mem_store    = (d.unit == UnitLsu) && d.mem_store;
      mem_d[s].mem_size     = d.mem_size;
      mem_d[s].mem_unsigned = d.mem_unsigned;
      mem_d[s].amo          = d.amo;
      mem_d[s].addr         = agu[s];
      mem_d[s].wdata        = opb_fast[s] << {agu[s][1:0], 3'b000};
      mem_d[s].be           = byte_enable(d.mem_size, agu[s][1:0]);
      mem_d[s].store_data   = store_data;
      mem_d[s].blocking     = (dl_pkg::dl_decode_region(Cfg, agu[s]) != dl_pkg::RegionSpm);
      mem_d[s].pmp_deny     = lsu_in_ex[s] && !pmp_allow;
      mem_d[s].csr_op       = d.csr_op;
      mem_d[s].csr_addr     = d.csr_addr;
      mem_d[s].csr_write    = (d.csr_op == CsrRw) || (d.rs1 != RegZero);
      mem_d[s].exc          = ex_instr_i[s].exc;
      mem_d[s].cause        = ex_instr_i[s].cause;
      mem_d[s].tval         = ex_instr_i[s].tval;
      mem_d[s].exc_debug    = ex_instr_i[s].exc_debug;

      case (d.unit)
        UnitBr:  mem_d[s].result = br_link[s];
        UnitDiv: mem_d[s].result = div_result_q;
        UnitCsr: mem_d[s].result = d.csr_imm ? d.imm : opa[s];
        default: mem_d[s].result = alu_result[s];
      endcase

      if (!ex_instr_i[s].exc) begin
        if (d.unit == UnitSys) begin
          case (d.sys_op)
            SysEcall: begin
              mem_d[s].exc = 1'b1;
              mem_d[s].cause = (priv_i == dl_pkg::PrivUser) ? CauseBits'(ExcEcallU) :
                                                              CauseBits'(ExcEcallM);
              mem_d[s].tval = '0;
            end
            SysEbreak: begin
              mem_d[s].exc = 1'b1;
              mem_d[s].exc_debug = (priv_i == dl_pkg::PrivUser) ? ebreaku_i : ebreakm_i;
              mem_d[s].cause     = mem_d[s].exc_debug ? CauseBits'(DbgCauseEbreak) :
                                                        CauseBits'(ExcBreakpoint);
              mem_d[s].tval = ex_instr_i[s].pc;
            end
            SysMret, SysDret: begin
              // dret is legal only in debug mode, where no instruction executes
              if ((d.sys_op == SysDret) || (priv_i == dl_pkg::PrivUser)) begin
                mem_d[s].exc   = 1'b1;
                mem_d[s].cause = CauseBits'(ExcIllegalInstr);
                mem_d[s].tval  = ex_instr_i[s].raw;
              end
            end
            default: ;
          endcase
        end else if (d.unit == UnitLsu) begin
          // priority: address breakpoint, misaligned, access fault
          if (trig_hit_i) begin
            mem_d[s].exc = 1'b1;
            mem_d[s].exc_debug = trig_debug_i;
            mem_d[s].cause = trig_debug_i ? CauseBits'(DbgCauseTrigger) : CauseBits'(ExcBreakpoint);
            mem_d[s].tval = agu[s];
          end else if (misaligned) begin
            mem_d[s].exc = 1'b1;
            mem_d[s].cause = store_like ? CauseBits'(ExcStoreMisaligned) :
                                          CauseBits'(ExcLoadMisaligned);
            mem_d[s].tval = agu[s];
          end else if (hole) begin
            mem_d[s].exc = 1'b1;
            mem_d[s].cause = store_like ? CauseBits'(ExcStoreAccessFault) :
                                          CauseBits'(ExcLoadAccessFault);
            mem_d[s].tval = agu[s];
          end
        end
      end
      mem_d[s].access = (d.unit == UnitLsu) && !mem_d[s].exc;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // EX/MEM register
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_valid_q <= '0;
    end else if (clear_i || flush_i) begin
      mem_valid_q <= '0;
    end else if (!mem_stall_i) begin
      mem_valid_q <= ex_advance ? slot_valid : 2'b00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!mem_stall_i && ex_advance) begin
      mem_q <= mem_d;
    end
  end

  assign mem_next_o = mem_d;
  assign div_wait_o = div_wait;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      mem_instr_o[s]       = mem_q[s];
      mem_instr_o[s].valid = mem_valid_q[s];
    end
  end

  logic unused_div_busy;
  assign unused_div_busy = div_busy ^ mul_valid_unused;

`ifndef SYNTHESIS
  a_one_lsu :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&lsu_in_ex));
  a_one_mul :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&mul_in_ex));
  // The ALU's result select is one-hot and its pre-shift select at most one-hot for every
  // valid instruction.
  logic [1:0] alu_ctrl_legal;
  for (genvar s = 0; s < 2; s++) begin : gen_alu_ctrl_check
    assign alu_ctrl_legal[s] = $onehot(ex_instr_i[s].alu.sel) && $onehot0(ex_instr_i[s].alu.shadd);
  end
  a_alu_select_onehot_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_instr_i[0].valid |-> alu_ctrl_legal[0]);
  a_alu_select_onehot_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_instr_i[1].valid |-> alu_ctrl_legal[1]);
  // Load data reaches EX only from a word load, and only into the operands that take it
  // (ALU and multiplier operands, store data); every other consumer was held in ID.
  logic wb_load_word;
  logic wb_load_slot;
  assign wb_load_slot = !wb_load[0];
  assign wb_load_word = (wb_instr_i[wb_load_slot].mem_size == SizeWord) ||
                        (wb_instr_i[wb_load_slot].amo != dl_pkg::AmoNone);
  logic [1:0] fast_a_unit;
  logic [1:0] fast_b_unit;
  logic [1:0] load_fwd_legal;
  for (genvar s = 0; s < 2; s++) begin : gen_load_fwd_check
    assign fast_a_unit[s] = (ex_instr_i[s].dec.unit == UnitAlu) ||
                            (ex_instr_i[s].dec.unit == UnitMul);
    assign fast_b_unit[s] = fast_a_unit[s] || ((ex_instr_i[s].dec.unit == UnitLsu) &&
                                               (ex_instr_i[s].dec.amo == dl_pkg::AmoNone));
    assign load_fwd_legal[s] =
        (!(ex_instr_i[s].dec.uses_rs1 && load_fwd_a[s]) || (wb_load_word && fast_a_unit[s])) &&
        (!(ex_instr_i[s].dec.uses_rs2 && load_fwd_b[s]) || (wb_load_word && fast_b_unit[s]));
  end
  a_load_fwd_word_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live[0] |-> load_fwd_legal[0]);
  a_load_fwd_word_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (live[1] && slot_valid[1]) |-> load_fwd_legal[1]);
  a_div_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ex_instr_i[1].valid && (ex_instr_i[1].dec.unit == UnitDiv)));
`endif

endmodule
