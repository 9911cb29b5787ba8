// fm_reg_master: the register-bus requester of the fabric master's register target. One access
// at a time from a queue; checks the protocol of the fabric-master document (Registers): the
// response is valid the cycle after the request handshake and held until ready (ready random),
// reg_req_ready low while a response is pending, src returned. Tests call read() and write().
class fm_reg_master;
  typedef struct {
    bit          we;
    logic [11:0] offset;
    logic [31:0] wdata;
    logic [3:0]  be;
  } op_t;

  typedef struct {
    logic [31:0] rdata;
    bit          err;
  } result_t;

  virtual fm_reg_if vif;
  dl_common_tb_pkg::dl_tb_report rpt;
  op_t              ops[$];
  result_t          results[$];
  bit               presenting;
  op_t              cur;
  bit               waiting;
  longint           req_cycle;
  bit               rsp_held;
  dl_pkg::dl_reg_rsp_t held;
  logic [3:0]       src;
  int unsigned      accesses;
  bit               clear_accepted;  // a write of CTRL.clear accepted in the observed cycle

  function new(virtual fm_reg_if vif, dl_common_tb_pkg::dl_tb_report rpt);
    this.vif = vif;
    this.rpt = rpt;
    src      = 4'($urandom);
  endfunction

  function void reset();
    ops.delete();
    presenting    = 1'b0;
    waiting       = 1'b0;
    rsp_held      = 1'b0;
    vif.req_valid = 1'b0;
    vif.rsp_ready = 1'b0;
  endfunction

  function void observe(longint t);
    clear_accepted = 1'b0;
    if (vif.s_rsp_valid && !waiting) begin
      rpt.error("register response without a request");
    end
    if (rsp_held) begin
      rpt.check(vif.s_rsp_valid && (vif.s_rsp == held), "register response changed before ready");
    end
    rsp_held = 1'b0;
    if (waiting) begin
      rpt.check(!vif.s_req_ready, "register request ready while a response is pending");
      if (vif.s_rsp_valid) begin
        if (vif.s_rsp_ready) begin
          result_t r;
          rpt.check(vif.s_rsp.src == src, "register response src");
          r.rdata = vif.s_rsp.rdata;
          r.err   = vif.s_rsp.err;
          results.push_back(r);
          waiting = 1'b0;
          accesses++;
        end else begin
          rsp_held = 1'b1;
          held     = vif.s_rsp;
        end
      end else begin
        rpt.error($sformatf("register response not valid %0d cycles after the request",
                            t - req_cycle));
      end
    end
    if (vif.s_req_valid && vif.s_req_ready) begin
      clear_accepted = cur.we && (cur.offset == 12'h004) && cur.be[0] && cur.wdata[0];
      presenting = 1'b0;
      waiting    = 1'b1;
      req_cycle  = t;
    end
  endfunction

  function void drive();
    if (!presenting && !waiting && (ops.size() > 0)) begin
      cur        = ops.pop_front();
      presenting = 1'b1;
    end
    vif.req_valid       = presenting;
    vif.req.offset      = cur.offset;
    vif.req.we          = cur.we;
    vif.req.be          = cur.be;
    vif.req.wdata       = cur.wdata;
    vif.req.src         = src;
    vif.req.try_only    = 1'($urandom);
    vif.rsp_ready       = $urandom_range(99) < 60;
  endfunction

  function bit idle();
    return (ops.size() == 0) && !presenting && !waiting;
  endfunction
endclass
