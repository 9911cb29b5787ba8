// dma_reg_driver: the register bus in front of the DMA page, one access at a time (a semaphore
// orders the test's threads), with the requester index the caller gives. It presents the
// request until ready, then takes the response with random response backpressure
// (rsp_ready_pct). Checks the target's side (DMA document, Registers): the response valid the
// cycle after acceptance, held stable until taken, src echoed, never without a request, ready
// low while a response waits; an access that gets no response within the time-out is an
// error. A reset ends the access in flight (returned with err and the flag aborted). With
// back_to_back an access that follows the previous one at once presents its request in the
// cycle after that response (two cycles per access when nothing stalls), as a core's stores
// would; otherwise one idle cycle lies between accesses.
class dma_reg_driver extends dma_reg_access;
  virtual dma_reg_if vif;
  dl_common_tb_pkg::dl_tb_report rpt;
  semaphore    lock;
  int unsigned rsp_ready_pct = 70;
  int unsigned timeout_cycles = 2000;
  int unsigned accesses;
  bit          busy;
  logic [3:0]  cur_src;
  logic [3:0]  be = 4'hF;         // byte enables of the following writes (tests of be)
  realtime     taken_time = -1;  // the falling edge at which the last response was taken
  bit          back_to_back;     // no idle cycle after a response taken at this falling edge

  function new(virtual dma_reg_if vif, dl_common_tb_pkg::dl_tb_report rpt);
    super.new();
    this.vif = vif;
    this.rpt = rpt;
    lock     = new(1);
    idle();
  endfunction

  function void idle();
    vif.req_valid = 1'b0;
    vif.req       = dl_pkg::dl_reg_req_t'({$urandom, $urandom});
    vif.rsp_ready = 1'b0;
  endfunction

  // Watches for a response while no access is in flight.
  task run();
    forever begin
      @(negedge vif.clk_i);
      // the edge whose response the access took is not "no access in flight", whichever of
      // the two processes runs first after it
      if (vif.s_rst_n && !busy && vif.s_rsp_valid && (taken_time != $time)) begin
        rpt.error("response with no access in flight");
      end
    end
  endtask

  virtual task access(logic [3:0] src, logic [11:0] offset, bit we, logic [31:0] wdata,
                      output logic [31:0] rdata, output bit err, output bit aborted);
    dl_pkg::dl_reg_req_t r;
    int unsigned         waited;
    bit                  got;
    bit                  first;
    dl_pkg::dl_reg_rsp_t held;
    lock.get();
    busy    = 1'b1;
    aborted = 1'b0;
    err     = 1'b1;
    rdata   = '0;
    if (!back_to_back || (taken_time != $time)) @(negedge vif.clk_i);
    r          = dl_pkg::dl_reg_req_t'({$urandom, $urandom});
    r.offset   = offset;
    r.we       = we;
    r.be       = we ? be : 4'hF;
    r.wdata    = we ? wdata : 32'($urandom);
    r.src      = src;
    r.try_only = 1'b0;
    cur_src    = r.src;
    vif.req_valid = 1'b1;
    vif.req       = r;
    vif.rsp_ready = $urandom_range(99) < rsp_ready_pct;
    waited = 0;
    // request until accepted
    forever begin
      @(negedge vif.clk_i);
      if (!vif.s_rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (vif.s_req_ready) break;
      waited++;
      if (waited > timeout_cycles) begin
        rpt.error($sformatf("request to offset %h not accepted in %0d cycles", offset, waited));
        aborted = 1'b1;
        break;
      end
      vif.rsp_ready = $urandom_range(99) < rsp_ready_pct;
    end
    vif.req_valid = 1'b0;
    vif.req       = dl_pkg::dl_reg_req_t'({$urandom, $urandom});
    got           = 1'b0;
    if (!aborted) begin
      rpt.check(!vif.s_rsp_valid, $sformatf("offset %h: response in the acceptance cycle",
                                             offset));
    end
    first = 1'b1;
    while (!aborted && !got) begin
      vif.rsp_ready = $urandom_range(99) < rsp_ready_pct;
      @(negedge vif.clk_i);
      if (!vif.s_rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (first) begin
        rpt.check(vif.s_rsp_valid === 1'b1,
                  $sformatf("offset %h: no response in the cycle after acceptance", offset));
        held  = vif.s_rsp;
        first = 1'b0;
      end else if (vif.s_rsp_valid) begin
        rpt.check(vif.s_rsp === held, $sformatf("offset %h: response changed while stalled",
                                                offset));
      end
      if (vif.s_rsp_valid) begin
        rpt.check(vif.s_req_ready !== 1'b1,
                  $sformatf("offset %h: request ready while a response waits", offset));
      end
      if (vif.s_rsp_valid && vif.s_rsp_ready) begin
        got        = 1'b1;
        taken_time = $time;
      end
      waited++;
      if (waited > timeout_cycles) begin
        rpt.error($sformatf("no response from offset %h in %0d cycles", offset, waited));
        aborted = 1'b1;
      end
    end
    if (got) begin
      rpt.check(vif.s_rsp.src == cur_src, $sformatf("response src %0d, request src %0d",
                                                    vif.s_rsp.src, cur_src));
      rdata = vif.s_rsp.rdata;
      err   = vif.s_rsp.err;
      accesses++;
    end
    vif.rsp_ready = 1'b0;
    busy          = 1'b0;
    lock.put();
  endtask

endclass
