// wq_test: the work-queue dispatcher's register test. One operation at a time: a register
// access on the target port from a random requester (cores with try_only = 1, so that no pop
// blocks; the slave path; the debug module), on the page or through the alias sub-window, or a
// push on the push port. Every answer is compared with wq_model (rdata, err, src), every push
// response (one cycle after the push, err when dropped), and when the unit is quiet the host
// interrupt and the event pulses counted per queue. Descriptors are unique (queue and sequence
// number in the high word), so a dispatch pop's answer names the queue it came from, which must
// be eligible and of the lowest class present. Directed steps (registers, error offsets, fill
// to full with the high watermark, overflow, drain with the low watermark, flush, counters),
// then +ops random operations.
class wq_test #(
  int unsigned NumQueues  = 2,
  int unsigned QueueDepth = 4,
  int unsigned NumClasses = 2,
  int unsigned NumCores   = 3
);
  localparam int unsigned NumSrcs = NumCores + 3;

  virtual wq_if #(NumQueues)                              vif;
  wq_model #(NumQueues, QueueDepth, NumClasses, NumCores) model;
  dl_common_tb_pkg::dl_tb_report                          rpt;
  int unsigned                                            seq;
  int unsigned                                            seen_events[NumQueues];
  int unsigned                                            accesses;
  int unsigned                                            pushes;
  int unsigned                                            drops;
  int unsigned                                            errs;

  function new(virtual wq_if #(NumQueues) vif);
    this.vif = vif;
    model    = new();
    rpt      = new("wq");
    seq      = 0;
    accesses = 0;
    pushes   = 0;
    drops    = 0;
    errs     = 0;
    foreach (seen_events[q]) seen_events[q] = 0;
  endfunction

  // counts the event pulses, every cycle
  task count_events();
    forever begin
      @(negedge vif.clk_i);
      for (int unsigned q = 0; q < NumQueues; q++) if (vif.event_line[q] === 1'b1) seen_events[q]++;
    end
  endtask

  task push(int unsigned q);
    logic [63:0] d;
    bit          dropped;
    @(negedge vif.clk_i);
    d = {4'hd, 4'(q), 8'(seq), 16'($urandom), 32'($urandom) & 32'hfffe_ffff};
    seq++;
    vif.push_valid = 1'b1;
    vif.push       = '{queue_idx: 3'(q), data: d};
    @(negedge vif.clk_i);
    rpt.check(vif.s_push_ready === 1'b1, "push port not ready");
    vif.push_valid = 1'b0;
    vif.push       = '{queue_idx: 3'($urandom), data: {$urandom, $urandom}};
    dropped        = model.push(q, d);
    pushes++;
    if (dropped) drops++;
    @(negedge vif.clk_i);
    rpt.check(vif.s_push_rsp_valid === 1'b1 && vif.s_push_rsp_err === dropped, $sformatf(
              "push to queue %0d: response valid %b err %b, the model expects err %b",
              q,
              vif.s_push_rsp_valid,
              vif.s_push_rsp_err,
              dropped
              ));
    repeat (2) @(negedge vif.clk_i);
  endtask

  task access (int unsigned src, bit alias_page, logic [11:0] offset, bit we,
               logic [31:0] wdata = '0, logic [3:0] be = 4'hf);
    dl_pkg::dl_reg_rsp_t        rsp;
    logic                [31:0] rdata;
    bit                         err;
    bit                         dispatch;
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
    model.access(src, alias_page, offset, we, be, wdata, rdata, err, dispatch);
    accesses++;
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
    if (dispatch) begin
      // the descriptor names its queue: an eligible queue of the lowest class, at its head
      int unsigned q;
      bit          cand[NumQueues];
      model.dispatch_candidates(src, cand);
      q = NumQueues;
      for (int unsigned k = 0; k < NumQueues; k++) begin
        if (cand[k] && (model.fifo[k][0][31:0] === rsp.rdata)) q = k;
      end
      rpt.check(!rsp.err && (rsp.src === dl_pkg::RegSrcBits'(src)) && (q < NumQueues), $sformatf(
                "dispatch pop by core %0d: rdata %h err %0d is no head of an eligible queue",
                src,
                rsp.rdata,
                rsp.err
                ));
      if (q < NumQueues) begin
        void'(model.take(src, q));
      end
      return;
    end
    if (err) errs++;
    if ((!we) && (((offset >= 12'h400) || alias_page) && (offset[6:0] == 7'h0c))) begin
      int unsigned c;
      c = alias_page ? src : (offset - 12'h400) >> 7;
      // the queue of an empty try-pop is not specified
      if (!model.queue_known[c]) begin
        rsp.rdata[10:8] = 3'b0;
        rdata[10:8]     = 3'b0;
      end
    end
    rpt.check((rsp.err === err) && (rsp.src === dl_pkg::RegSrcBits'(src)) && (rsp.rdata === rdata),
              $sformatf(
              "%s %s%h from %0d: rdata %h err %0d src %0d, the model expects %h err %0d",
              we ? "write" : "read",
              alias_page ? "alias " : "",
              offset,
              src,
              rsp.rdata,
              rsp.err,
              rsp.src,
              rdata,
              err
              ));
  endtask

  task check_quiet();
    repeat (4) @(negedge vif.clk_i);
    rpt.check(vif.irq_host === model.irq_host(), $sformatf(
              "irq_host_o %b, the model expects %b", vif.irq_host, model.irq_host()));
    for (int unsigned q = 0; q < NumQueues; q++) begin
      rpt.check(
        seen_events[q] == model.events[q], $sformatf(
        "queue %0d: %0d event pulses, the model expects %0d", q, seen_events[q], model.events[q]));
    end
  endtask

  function logic [11:0] qreg(int unsigned q, int unsigned word);
    return 12'h100 + 12'(q * 32) + 12'(word * 4);
  endfunction

  function logic [11:0] pop_reg(int unsigned c, int unsigned off);
    return 12'h400 + 12'(c * 128) + 12'(off);
  endfunction

  task read_all();
    for (int unsigned o = 0; o < 12'h800; o += 4) begin
      // pop offsets read by the slave path: the empty value, no side effect
      access (NumCores, 1'b0, 12'(o), 1'b0);
    end
  endtask

  task random_op();
    int unsigned src;
    int unsigned q;
    int unsigned c;
    logic [31:0] v;
    q   = $urandom_range(NumQueues);  // one past the queues
    c   = $urandom_range(NumCores - 1);
    src = $urandom_range(NumSrcs - 1);
    v   = $urandom;
    case ($urandom_range(
      11
    ))
      0, 1, 2: push((q < NumQueues) || dl_common_tb_pkg::dl_tb_chance(20) ? q : 0);
      3: access (c, 1'b0, pop_reg(c, $urandom_range(1) * 4), 1'b0);
      4: access (c, 1'b1, 12'($urandom_range(1) * 4), 1'b0);
      5: begin
        // a directed try-pop (QPOP or QTRYPOP), of an absent queue too
        logic [11:0] off;
        off = 12'h020 + 12'($urandom_range(1) * 32) + 12'(q * 4);
        if (dl_common_tb_pkg::dl_tb_chance(50)) access (c, 1'b1, off, 1'b0);
        else access (c, 1'b0, pop_reg(c, off), 1'b0);
      end
      6: access (src, 1'b0, pop_reg(c, 8 + $urandom_range(1) * 4), 1'b0);
      7:
      access (src, 1'b0, qreg(q, 0), 1'b1, {
              6'b0,
              v[25:24],
              v[23:16],
              8'($urandom_range(3)),
              2'b0,
              v[5:4],
              3'b0,
              !dl_common_tb_pkg::dl_tb_chance(15)
              }, dl_common_tb_pkg::dl_tb_chance(20) ? 4'($urandom_range(15, 1)) : 4'hf);
      8:
      access (src, 1'b0, qreg(q, 1), 1'b1, {
              16'($urandom_range(QueueDepth + 1)), 16'($urandom_range(QueueDepth + 1))});
      9: access (src, 1'b0, qreg(q, 2), dl_common_tb_pkg::dl_tb_chance(30), {13'b0, v[2:0], 16'b0});
      10:
      access (src, 1'b0, qreg(q, $urandom_range(7)), dl_common_tb_pkg::dl_tb_chance(10),
              (q < NumQueues) && dl_common_tb_pkg::dl_tb_chance(90) ? 32'h2 : 32'h1);
      default: access (src, 1'b0, 12'($urandom_range(1023) * 4), 1'b0);
    endcase
  endtask

  task run(int unsigned ops);
    read_all();
    check_quiet();
    // queue 0: enabled, high watermark at the depth, low at 1, both interrupt enables
    access (NumCores, 1'b0, qreg(0, 0), 1'b1, 32'h0307_0101);
    access (NumCores, 1'b0, qreg(0, 1), 1'b1, {16'd1, 16'(QueueDepth)});
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      push(0);
      access (NumCores, 1'b0, qreg(0, 2), 1'b0);
    end
    check_quiet();
    // full: the next push is dropped and sets OVERFLOW
    push(0);
    access (NumCores, 1'b0, qreg(0, 2), 1'b0);
    access (NumCores, 1'b0, 12'h008, 1'b0);
    access (NumCores, 1'b0, 12'h00c, 1'b0);
    check_quiet();
    access (NumCores, 1'b0, 12'h008, 1'b1, 32'h1);
    access (NumCores, 1'b0, qreg(0, 2), 1'b1, 32'h0002_0000);
    access (NumCores, 1'b0, qreg(0, 2), 1'b0);
    check_quiet();
    // drain through every kind of pop; the low watermark at 1
    access (0, 1'b0, pop_reg(0, 4), 1'b0);
    access (0, 1'b0, pop_reg(0, 8), 1'b0);
    access (0, 1'b0, pop_reg(0, 12), 1'b0);
    access (1, 1'b1, 12'h020, 1'b0);
    access (2, 1'b0, pop_reg(2, 12'h40), 1'b0);
    access (NumCores, 1'b0, qreg(0, 2), 1'b0);
    check_quiet();
    access (0, 1'b1, 12'h000, 1'b0);
    access (0, 1'b1, 12'h004, 1'b0);
    access (0, 1'b1, 12'h00c, 1'b0);
    access (NumCores, 1'b0, qreg(0, 2), 1'b0);
    for (int unsigned w = 0; w < 8; w++) access (NumCores, 1'b0, qreg(0, w), 1'b0);
    check_quiet();
    // a disabled queue: pushes dropped, directed pops answer ERROR
    push(1);
    access (1, 1'b0, pop_reg(1, 12'h44), 1'b0);
    access (1, 1'b0, pop_reg(1, 12'h0c), 1'b0);
    access (1, 1'b0, pop_reg(1, 12'h20 + 4 * NumQueues), 1'b0);
    access (1, 1'b0, pop_reg(1, 12'h0c), 1'b0);
    push(NumQueues);
    check_quiet();
    // flush and counter clear
    access (NumCores, 1'b0, qreg(1, 0), 1'b1, 32'h0007_0301);
    push(1);
    push(1);
    access (NumCores, 1'b0, qreg(1, 6), 1'b1, 32'h1);
    access (NumCores, 1'b0, qreg(1, 2), 1'b0);
    access (NumCores, 1'b0, qreg(1, 3), 1'b0);
    access (NumCores, 1'b0, qreg(1, 6), 1'b1, 32'h2);
    access (NumCores, 1'b0, qreg(1, 3), 1'b0);
    check_quiet();
    for (int unsigned i = 0; i < ops; i++) begin
      random_op();
      if (dl_common_tb_pkg::dl_tb_chance(10)) check_quiet();
    end
    check_quiet();
    read_all();
  endtask
endclass
