// dl_core_data_agent: answers the core's data port (dl_data_req_t / dl_data_rsp_t) as the data
// router and its targets do.
//   scratchpad (0x1000_0000): grant in the request cycle or after a random wait, response exactly
//     one cycle after the grant; AMOs and LR/SC execute here, atomically, with one reservation;
//   fabric (0x8000_0000, 1 MiB, the fetch memory): uncached, fab_lat_min..max cycles;
//   peripheral range, holes, fabric outside the memory, AMO/LR/SC outside the scratchpad and the
//   injected error word: err.
// A cancelled access (data_cancel in its grant cycle) has no side effect and still gets one
// response. Writes to the test-bench control page (0x800F_F000) also reach the memory and are
// passed to the environment (ctrl_write), which sequences interrupts, debug requests and markers.
// Checks: byte enables match a naturally aligned access, a scratchpad response is never queued
// behind a slower one (uncached accesses block), no response is owed at reset.
class dl_core_data_agent;

  localparam logic [31:0] CtrlBase = 32'h800F_F000;

  typedef struct {
    logic [31:0] rdata;
    logic        err;
    longint      due;
  } response_t;

  virtual dl_core_tb_if                 vif;
  dl_core_tb_cfg                        cfg;
  dl_core_mem                           mem;
  dl_common_tb_pkg::dl_tb_report        report;

  response_t                            responses  [$];
  longint                               last_due;
  bit                                   resv_valid;
  logic                          [31:0] resv_addr;
  int unsigned                          granted;
  int unsigned                          cancelled;
  // this cycle: a granted, not cancelled access, and whether its response is an error
  bit                                   performed;
  bit                                   performed_err;
  // control-page writes for the environment: offset and data, taken by the environment
  logic                          [11:0] ctrl_offset[$];
  logic                          [31:0] ctrl_data  [$];

  function new(virtual dl_core_tb_if vif, dl_core_tb_cfg cfg, dl_core_mem mem,
               dl_common_tb_pkg::dl_tb_report report);
    this.vif    = vif;
    this.cfg    = cfg;
    this.mem    = mem;
    this.report = report;
    reset();
  endfunction

  function void reset();
    responses.delete();
    last_due   = 0;
    resv_valid = 1'b0;
  endfunction

  function void drive(longint cycle);
    vif.gnt_allow = cfg.chance(cfg.data_gnt_pct);
    if ((responses.size() > 0) && (responses[0].due <= cycle)) begin
      if (!(responses[0].due == cycle))
        report.error($sformatf(
                     "data response due in cycle %0d delivered in %0d", responses[0].due, cycle));
      vif.data_rsp_valid = 1'b1;
      vif.data_rsp.rdata = responses[0].rdata;
      vif.data_rsp.err   = responses[0].err;
      void'(responses.pop_front());
    end else begin
      vif.data_rsp_valid = 1'b0;
      vif.data_rsp       = 'x;
    end
  endfunction

  static function bit be_ok(logic [31:0] addr, logic [3:0] be);
    case (be)
      4'b0001: return addr[1:0] == 2'd0;
      4'b0010: return addr[1:0] == 2'd1;
      4'b0100: return addr[1:0] == 2'd2;
      4'b1000: return addr[1:0] == 2'd3;
      4'b0011: return addr[1:0] == 2'd0;
      4'b1100: return addr[1:0] == 2'd2;
      4'b1111: return addr[1:0] == 2'd0;
      default: return 1'b0;
    endcase
  endfunction

  // One AMO on the old word; returns the new word.
  static function logic [31:0] amo_result(dl_pkg::dl_amo_e amo, logic [31:0] old_word,
                                          logic [31:0] operand);
    case (amo)
      dl_pkg::AmoSwap: return operand;
      dl_pkg::AmoAdd:  return old_word + operand;
      dl_pkg::AmoXor:  return old_word ^ operand;
      dl_pkg::AmoAnd:  return old_word & operand;
      dl_pkg::AmoOr:   return old_word | operand;
      dl_pkg::AmoMin:  return ($signed(old_word) < $signed(operand)) ? old_word : operand;
      dl_pkg::AmoMax:  return ($signed(old_word) > $signed(operand)) ? old_word : operand;
      dl_pkg::AmoMinu: return (old_word < operand) ? old_word : operand;
      dl_pkg::AmoMaxu: return (old_word > operand) ? old_word : operand;
      default:         return old_word;
    endcase
  endfunction

  // Performs one granted, not cancelled access; returns its response.
  function void access (dl_pkg::dl_data_req_t req, output logic [31:0] rdata, output logic err);
    logic [31:0] word_addr;
    logic [31:0] old_word;
    bit          spm;
    bit          fabric;
    word_addr = {req.addr[31:2], 2'b00};
    spm       = mem.in_spm(word_addr);
    fabric    = mem.in_fabric(word_addr);
    rdata     = '0;
    err       = 1'b0;
    if ((!spm && !fabric) || (cfg.data_err_en && (word_addr == {cfg.data_err_addr[31:2], 2'b00})))
    begin
      err = 1'b1;
      return;
    end
    if ((req.amo != dl_pkg::AmoNone) && !spm) begin
      err = 1'b1;
      return;
    end
    old_word = mem.read32(word_addr);
    case (req.amo)
      dl_pkg::AmoNone: begin
        if (req.we) begin
          mem.write32(word_addr, req.wdata, req.be, 1'b1);
          if (resv_valid && (resv_addr == word_addr)) resv_valid = 1'b0;
          if (word_addr[31:12] == CtrlBase[31:12]) begin
            ctrl_offset.push_back(req.addr[11:0]);
            ctrl_data.push_back(req.wdata);
          end
        end else begin
          rdata = old_word;
        end
      end
      dl_pkg::AmoLr: begin
        rdata      = old_word;
        resv_valid = 1'b1;
        resv_addr  = word_addr;
      end
      dl_pkg::AmoSc: begin
        if (resv_valid && (resv_addr == word_addr)) begin
          mem.write32(word_addr, req.wdata, 4'hf, 1'b1);
          rdata = 32'd0;
        end else begin
          rdata = 32'd1;
        end
        resv_valid = 1'b0;
      end
      default: begin
        rdata = old_word;
        mem.write32(word_addr, amo_result(req.amo, old_word, req.wdata), 4'hf, 1'b1);
        if (resv_valid && (resv_addr == word_addr)) resv_valid = 1'b0;
      end
    endcase
  endfunction

  function void sample (longint cycle);
    dl_pkg::dl_data_req_t        req;
    logic                 [31:0] rdata;
    logic                        err;
    longint                      due;
    bit                          one_cycle;
    performed     = 1'b0;
    performed_err = 1'b0;
    if (!vif.rst_ni) begin
      return;
    end
    if (vif.data_req_valid !== 1'b1) begin
      if (!(vif.data_req_valid === 1'b0))
        report.error($sformatf("data_req_valid is %b", vif.data_req_valid));
      return;
    end
    if (vif.data_gnt !== 1'b1) begin
      return;
    end
    req = vif.data_req;
    granted++;
    if (!(be_ok(req.addr, req.be)))
      report.error(
        $sformatf(
        "data request %h with byte enables %b: not a naturally aligned access", req.addr, req.be));
    if (!((req.amo == dl_pkg::AmoNone) || (req.be == 4'hf)))
      report.error($sformatf("AMO/LR/SC at %h with byte enables %b", req.addr, req.be));
    if (!($isunknown(vif.data_cancel) == 0)) report.error("data_cancel unknown in a grant cycle");
    one_cycle = !mem.in_fabric(req.addr) &&
      !((req.addr >= dl_pkg::PeriphBase) && (req.addr <= dl_pkg::PeriphEnd));
    if (vif.data_cancel === 1'b1) begin
      cancelled++;
      rdata = '0;
      err   = 1'b0;
    end else begin
      access (req, rdata, err);
      performed     = 1'b1;
      performed_err = err;
    end
    due = one_cycle ? cycle + 1 : cycle + cfg.pick(cfg.fab_lat_min, cfg.fab_lat_max);
    if (one_cycle) begin
      if (!(last_due < due))
        report.error($sformatf(
                     "scratchpad access %h granted while an uncached response is owed", req.addr));
    end
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    responses.push_back('{rdata: rdata, err: err, due: due});
  endfunction

  function int unsigned outstanding();
    return responses.size();
  endfunction

endclass
