// dl_core_pkg: definitions shared by the parts of dl_core.
// The decoded-instruction struct (decoder -> issue -> execute), the operation encodings of the
// ALU, branch unit, multiplier/divider and load/store unit, the instruction bundle that the
// front end (IF, AL) hands to decode, and the redirect and predictor-update structs that the back
// end returns to the front end, and the ALU control word that ID/IS decodes from alu_op_e into the
// ID/EX register (function alu_decode), so that EX sees one-hot selects straight from flops.
package dl_core_pkg;

  localparam int unsigned GhrBits = 12;  // gshare global history, folded onto the BHT index

  typedef enum logic [4:0] {
    AluAdd    = 5'd0,
    AluSub    = 5'd1,
    AluSll    = 5'd2,
    AluSlt    = 5'd3,
    AluSltu   = 5'd4,
    AluXor    = 5'd5,
    AluSrl    = 5'd6,
    AluSra    = 5'd7,
    AluOr     = 5'd8,
    AluAnd    = 5'd9,
    // Zba
    AluSh1add = 5'd10,
    AluSh2add = 5'd11,
    AluSh3add = 5'd12,
    // Zbb
    AluAndn   = 5'd13,
    AluOrn    = 5'd14,
    AluXnor   = 5'd15,
    AluClz    = 5'd16,
    AluCtz    = 5'd17,
    AluCpop   = 5'd18,
    AluMax    = 5'd19,
    AluMaxu   = 5'd20,
    AluMin    = 5'd21,
    AluMinu   = 5'd22,
    AluSextb  = 5'd23,
    AluSexth  = 5'd24,
    AluZexth  = 5'd25,
    AluRol    = 5'd26,
    AluRor    = 5'd27,
    AluOrcb   = 5'd28,
    AluRev8   = 5'd29
  } alu_op_e;

  // ALU result select, one-hot: the unit output that becomes the result.
  typedef struct packed {
    logic sum;    // add, sub, sh1add..sh3add
    logic lt;     // slt, sltu
    logic min;    // min, minu
    logic max;    // max, maxu
    logic shift;  // sll, srl, sra, rol, ror
    logic logic_xor;  // xor, xnor
    logic logic_or;   // or, orn
    logic logic_and;  // and, andn
    logic count;  // clz, ctz
    logic cpop;
    logic sextb;
    logic sexth;
    logic zexth;
    logic orcb;
    logic rev8;
  } alu_sel_t;

  // ALU control, decoded in ID/IS and registered in ID/EX: the adder and shifter controls and the
  // one-hot result select, so that the EX result is an AND-OR of the unit outputs.
  typedef struct packed {
    logic       subtract;        // adder B inverted with carry in: sub, slt(u), min(u), max(u)
    logic       signed_cmp;      // operands sign-extended to 33 bits: slt, min, max
    logic [2:0] shadd;           // one-hot pre-shift of adder A by 1, 2, 3 (sh1add..sh3add)
    logic       shift_left;      // sll, rol: funnel on the bit-reversed operand
    logic       shift_arith;     // sra: upper funnel half is the sign
    logic       shift_rotate;    // ror, rol: upper funnel half is the operand
    logic       count_trailing;  // ctz: count on the bit-reversed operand
    logic       invert_b;        // andn, orn, xnor: logic ops on ~b
    alu_sel_t   sel;
  } alu_ctrl_t;

  // Decodes an ALU operation into its control word; an unknown code selects the adder sum.
  function automatic alu_ctrl_t alu_decode(input alu_op_e op);
    alu_ctrl_t c;
    c = '0;
    case (op)
      AluSub: begin
        c.subtract = 1'b1;
        c.sel.sum  = 1'b1;
      end
      AluSlt, AluSltu: begin
        c.subtract   = 1'b1;
        c.signed_cmp = (op == AluSlt);
        c.sel.lt     = 1'b1;
      end
      AluMin, AluMinu: begin
        c.subtract   = 1'b1;
        c.signed_cmp = (op == AluMin);
        c.sel.min    = 1'b1;
      end
      AluMax, AluMaxu: begin
        c.subtract   = 1'b1;
        c.signed_cmp = (op == AluMax);
        c.sel.max    = 1'b1;
      end
      AluSh1add: begin
        c.shadd   = 3'b001;
        c.sel.sum = 1'b1;
      end
      AluSh2add: begin
        c.shadd   = 3'b010;
        c.sel.sum = 1'b1;
      end
      AluSh3add: begin
        c.shadd   = 3'b100;
        c.sel.sum = 1'b1;
      end
      AluSll: begin
        c.shift_left = 1'b1;
        c.sel.shift  = 1'b1;
      end
      AluSrl:   c.sel.shift = 1'b1;
      AluSra: begin
        c.shift_arith = 1'b1;
        c.sel.shift   = 1'b1;
      end
      AluRol: begin
        c.shift_left   = 1'b1;
        c.shift_rotate = 1'b1;
        c.sel.shift    = 1'b1;
      end
      AluRor: begin
        c.shift_rotate = 1'b1;
        c.sel.shift    = 1'b1;
      end
      AluXor:   c.sel.logic_xor = 1'b1;
      AluOr:    c.sel.logic_or = 1'b1;
      AluAnd:   c.sel.logic_and = 1'b1;
      AluAndn: begin
        c.invert_b = 1'b1;
        c.sel.logic_and = 1'b1;
      end
      AluOrn: begin
        c.invert_b = 1'b1;
        c.sel.logic_or = 1'b1;
      end
      AluXnor: begin
        c.invert_b = 1'b1;
        c.sel.logic_xor = 1'b1;
      end
      AluClz:   c.sel.count = 1'b1;
      AluCtz: begin
        c.count_trailing = 1'b1;
        c.sel.count      = 1'b1;
      end
      AluCpop:  c.sel.cpop = 1'b1;
      AluSextb: c.sel.sextb = 1'b1;
      AluSexth: c.sel.sexth = 1'b1;
      AluZexth: c.sel.zexth = 1'b1;
      AluOrcb:  c.sel.orcb = 1'b1;
      AluRev8:  c.sel.rev8 = 1'b1;
      default:  c.sel.sum = 1'b1;  // add, and codes that do not exist
    endcase
    return c;
  endfunction

  typedef enum logic [3:0] {
    BrNone = 4'd0,
    BrEq   = 4'd1,
    BrNe   = 4'd2,
    BrLt   = 4'd3,
    BrGe   = 4'd4,
    BrLtu  = 4'd5,
    BrGeu  = 4'd6,
    BrJal  = 4'd7,  // target pc + imm, rd = pc + length
    BrJalr = 4'd8   // target (rs1 + imm) & ~1, rd = pc + length
  } br_op_e;

  typedef enum logic [2:0] {
    MdMul    = 3'd0,
    MdMulh   = 3'd1,
    MdMulhsu = 3'd2,
    MdMulhu  = 3'd3,
    MdDiv    = 3'd4,
    MdDivu   = 3'd5,
    MdRem    = 3'd6,
    MdRemu   = 3'd7
  } md_op_e;

  typedef enum logic [1:0] {
    SizeByte = 2'd0,
    SizeHalf = 2'd1,
    SizeWord = 2'd2
  } mem_size_e;

  typedef enum logic [1:0] {
    CsrRw = 2'd1,  // csrrw(i)
    CsrRs = 2'd2,  // csrrs(i)
    CsrRc = 2'd3   // csrrc(i)
  } csr_op_e;

  typedef enum logic [2:0] {
    UnitAlu = 3'd0,  // also lui, auipc
    UnitBr  = 3'd1,  // branches, jal, jalr
    UnitMul = 3'd2,
    UnitDiv = 3'd3,
    UnitLsu = 3'd4,  // loads, stores, AMOs, LR/SC
    UnitCsr = 3'd5,
    UnitSys = 3'd6   // ecall, ebreak, mret, dret, wfi, fence, fence.i
  } unit_e;

  typedef enum logic [2:0] {
    SysNone   = 3'd0,
    SysEcall  = 3'd1,
    SysEbreak = 3'd2,
    SysMret   = 3'd3,
    SysDret   = 3'd4,
    SysWfi    = 3'd5,
    SysFence  = 3'd6,
    SysFencei = 3'd7
  } sys_op_e;

  typedef enum logic [1:0] {
    OpaRs1  = 2'd0,
    OpaPc   = 2'd1,
    OpaZero = 2'd2
  } opa_sel_e;

  typedef enum logic {
    OpbRs2 = 1'b0,
    OpbImm = 1'b1
  } opb_sel_e;

  // Output of dl_core_decoder for one instruction. Register indices are valid when the matching
  // use flag is set; rd is never 0 when writes_rd is set.
  typedef struct packed {
    logic            illegal;       // illegal instruction exception at WB
    unit_e           unit;
    alu_op_e         alu_op;
    br_op_e          br_op;
    md_op_e          md_op;
    sys_op_e         sys_op;
    opa_sel_e        opa_sel;
    opb_sel_e        opb_sel;
    logic [31:0]     imm;
    logic [4:0]      rs1;
    logic [4:0]      rs2;
    logic [4:0]      rd;
    logic            uses_rs1;
    logic            uses_rs2;
    logic            writes_rd;
    // load/store unit
    logic            mem_load;      // load, LR, AMO (reads)
    logic            mem_store;     // store, SC, AMO (writes)
    mem_size_e       mem_size;
    logic            mem_unsigned;
    dl_pkg::dl_amo_e amo;
    // CSR
    csr_op_e         csr_op;
    logic            csr_imm;       // zimm in rs1 field replaces rs1 value
    logic [11:0]     csr_addr;
    // pairing: issues alone (CSR, fence, fence.i, AMO, LR/SC, system, illegal)
    logic            single_issue;
  } decoded_t;

  // One instruction from the front end (AL stage) to decode. Slot 0 is older than slot 1.
  // instr is the 32-bit form (RVC expanded); raw holds the fetched bits (low 16 for RVC).
  typedef struct packed {
    logic               valid;
    logic [31:0]        pc;
    logic [31:0]        instr;
    logic [31:0]        raw;
    logic               compressed;
    logic               fetch_err;    // instruction access fault, taken if it reaches WB
    logic               err_second;   // the fault lies in the last halfword's block only
    logic [31:1]        pc_second;    // address of the last halfword (the PC's for RVC)
    logic               pred_taken;   // front end redirected after this instruction
    logic [31:0]        pred_target;
    logic [GhrBits-1:0] ghr;          // global history the prediction used
  } fe_instr_t;

  // Redirect from the back end: EX (mispredict, including a predicted-taken that was not taken)
  // or WB (trap, mret, dret, fence.i, debug entry, restore). Takes effect the next cycle; every
  // instruction the front end holds or has in flight is discarded.
  typedef struct packed {
    logic        valid;
    logic [31:0] pc;
  } redirect_t;

  // Predictor training from EX for every resolved branch or jump, in program order.
  typedef struct packed {
    logic               valid;
    logic [31:0]        pc;          // address of the branch or jump
    logic               compressed;
    logic               is_cond;     // conditional branch
    logic               is_call;     // jal/jalr with rd = x1 or x5
    logic               is_ret;      // jalr with rs1 = x1 or x5, rd != rs1
    logic               taken;
    logic [31:0]        target;
    logic               mispredict;
    logic [GhrBits-1:0] ghr;         // history at prediction, to index the BHT entry
  } bp_update_t;

  // Stall-cause events for mhpmcounters (mhpmevent selects one index).
  typedef enum logic [4:0] {
    HpmNone        = 5'd0,
    HpmLoadUse     = 5'd1,  // cycles lost to the load-use interlock
    HpmGrantWait   = 5'd2,  // cycles a data request waits for its grant or response
    HpmFetchMiss   = 5'd3,  // cycles decode has no instruction
    HpmMispredict  = 5'd4,  // cycles lost to mispredict flushes
    HpmDivider     = 5'd5,  // cycles waiting on the divider
    HpmMispredicts = 5'd6,  // mispredicted branches and jumps
    HpmLoads       = 5'd7,
    HpmStores      = 5'd8
  } hpm_event_e;

  // Exception causes (mcause with interrupt bit 0).
  localparam logic [31:0] ExcInstrMisaligned = 32'd0;
  localparam logic [31:0] ExcInstrAccessFault = 32'd1;
  localparam logic [31:0] ExcIllegalInstr = 32'd2;
  localparam logic [31:0] ExcBreakpoint = 32'd3;
  localparam logic [31:0] ExcLoadMisaligned = 32'd4;
  localparam logic [31:0] ExcLoadAccessFault = 32'd5;
  localparam logic [31:0] ExcStoreMisaligned = 32'd6;
  localparam logic [31:0] ExcStoreAccessFault = 32'd7;
  localparam logic [31:0] ExcEcallU = 32'd8;
  localparam logic [31:0] ExcEcallM = 32'd11;

endpackage
