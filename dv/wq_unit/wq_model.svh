// wq_model: reference model of the work-queue dispatcher's registers and queues for accesses made
// one at a time, written from the work-queue dispatcher document (Push; Pop registers and
// addresses; Dispatch; Watermarks, events, overflow and interrupts; Registers): the queues'
// descriptors, configuration, flags and counters, each core's POP_HI and POP_STATUS, and the
// event pulses each queue owes. Pops are try-pops (never blocking). A dispatch pop may take any
// eligible queue of the lowest class present (the weighted round-robin order is not predicted):
// pop_from() takes the queue the answer identifies and access() checks that it was eligible.
class wq_model #(
  int unsigned NumQueues  = 2,
  int unsigned QueueDepth = 4,
  int unsigned NumClasses = 2,
  int unsigned NumCores   = 3
);
  localparam logic [31:0] Empty = dl_pkg::RegRetryValue;
  localparam int unsigned ResNone = 0;
  localparam int unsigned ResDesc = 1;
  localparam int unsigned ResEmpty = 2;
  localparam int unsigned ResError = 4;

  logic        [63:0] fifo       [NumQueues] [$];
  bit                 en         [NumQueues];
  logic        [ 1:0] cls        [NumQueues];
  logic        [ 7:0] weight     [NumQueues];
  logic        [ 7:0] affinity   [NumQueues];
  bit                 high_ie    [NumQueues];
  bit                 low_ie     [NumQueues];
  logic        [15:0] high       [NumQueues];
  logic        [15:0] low        [NumQueues];
  bit                 overflow   [NumQueues];
  bit                 high_flag  [NumQueues];
  bit                 low_flag   [NumQueues];
  logic        [31:0] pushed     [NumQueues];
  logic        [31:0] popped     [NumQueues];
  logic        [31:0] dropped    [NumQueues];
  int unsigned        events     [NumQueues];
  logic        [31:0] pop_hi     [ NumCores];
  logic        [ 2:0] pop_result [ NumCores];
  logic        [ 2:0] pop_queue  [ NumCores];
  bit                 queue_known[ NumCores];
  int unsigned        takes;

  function new();
    takes = 0;
    reset();
  endfunction

  function void reset();
    for (int unsigned q = 0; q < NumQueues; q++) begin
      fifo[q].delete();
      en[q]        = 1'b0;
      cls[q]       = (NumClasses > 1) ? 2'd1 : 2'd0;
      weight[q]    = 8'd1;
      affinity[q]  = 8'((1 << NumCores) - 1);
      high_ie[q]   = 1'b0;
      low_ie[q]    = 1'b0;
      high[q]      = 16'(QueueDepth);
      low[q]       = '0;
      overflow[q]  = 1'b0;
      high_flag[q] = 1'b0;
      low_flag[q]  = 1'b0;
      pushed[q]    = '0;
      popped[q]    = '0;
      dropped[q]   = '0;
      events[q]    = 0;
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      pop_hi[c]      = '0;
      pop_result[c]  = ResNone;
      pop_queue[c]   = '0;
      queue_known[c] = 1'b1;
    end
  endfunction

  // The occupancy of queue q changed from prev to its size now: crossings and events.
  function void occupancy_changed(int unsigned q, int unsigned prev);
    int unsigned occ;
    occ = fifo[q].size();
    if ((prev < high[q]) && (occ >= high[q])) begin
      high_flag[q] = 1'b1;
      events[q]++;
    end else if ((prev == 0) && (occ > 0)) begin
      events[q]++;
    end
    if ((prev > low[q]) && (occ <= low[q])) low_flag[q] = 1'b1;
  endfunction

  // A push: whether it is dropped.
  function bit push(int unsigned q, logic [63:0] data);
    int unsigned prev;
    if (q >= NumQueues) return 1'b1;
    if (!en[q] || (fifo[q].size() >= QueueDepth)) begin
      dropped[q]++;
      if (en[q]) overflow[q] = 1'b1;
      return 1'b1;
    end
    prev = fifo[q].size();
    fifo[q].push_back(data);
    pushed[q]++;
    occupancy_changed(q, prev);
    return 1'b0;
  endfunction

  function bit eligible(int unsigned c, int unsigned q);
    return (q < NumQueues) && en[q] && (fifo[q].size() != 0) && affinity[q][c];
  endfunction

  // The lowest class among core c's eligible queues (NumClasses if none).
  function int unsigned best_class(int unsigned c);
    int unsigned k;
    k = NumClasses;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (eligible(c, q) && (cls[q] < k)) k = cls[q];
    end
    return k;
  endfunction

  function logic [31:0] take(int unsigned c, int unsigned q);
    logic [63:0] d;
    int unsigned prev;
    prev = fifo[q].size();
    d = fifo[q].pop_front();
    popped[q]++;
    takes++;
    occupancy_changed(q, prev);
    pop_hi[c]      = d[63:32];
    pop_result[c]  = ResDesc;
    pop_queue[c]   = 3'(q);
    queue_known[c] = 1'b1;
    return d[31:0];
  endfunction

  function bit irq(int unsigned q);
    return overflow[q] || (high_flag[q] && high_ie[q]) || (low_flag[q] && low_ie[q]);
  endfunction

  function bit irq_host();
    bit v;
    v = 1'b0;
    for (int unsigned q = 0; q < NumQueues; q++) v |= irq(q);
    return v;
  endfunction

  static function logic [31:0] byte_mask(logic [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  function logic [31:0] qcfg(int unsigned q);
    return {6'b0, low_ie[q], high_ie[q], affinity[q], weight[q], 2'b0, cls[q], 3'b0, en[q]};
  endfunction

  // A dispatch try-pop by core c: the queues the answer may come from.
  function void dispatch_candidates(int unsigned c, output bit cand[NumQueues]);
    int unsigned k;
    k = best_class(c);
    for (int unsigned q = 0; q < NumQueues; q++) cand[q] = eligible(c, q) && (cls[q] == k);
  endfunction

  // One access by src (one at a time). For a dispatch pop that found work, rdata is not
  // predicted here: the test identifies the descriptor, checks the candidates and calls take().
  function void access (int unsigned src, bit alias_page, logic [11:0] offset, bit we,
                        logic [3:0] be, logic [31:0] wdata, output logic [31:0] rdata,
                        output bit err, output bit dispatch);
    logic [31:0] bm;
    logic [31:0] v;
    int unsigned q;
    int unsigned c;
    bm       = byte_mask(be);
    rdata    = '0;
    err      = 1'b0;
    dispatch = 1'b0;
    if (alias_page) begin
      if (offset >= 12'h080) err = 1'b1;
      else pop_block(src, src, offset[6:0], we, rdata, err, dispatch);
      if (we) rdata = '0;
      return;
    end
    if (offset < 12'h100) begin
      case (offset)
        12'h000: rdata = 32'h444C_5751;
        12'h004:
        rdata = {12'h0, 4'(NumCores), 4'(NumClasses), 4'($clog2(QueueDepth)), 4'h0, 4'(NumQueues)};
        12'h008: begin
          for (q = 0; q < NumQueues; q++) begin
            rdata[q] = overflow[q];
            if (we && wdata[q] && be[0]) overflow[q] = 1'b0;
          end
        end
        12'h00c: for (q = 0; q < NumQueues; q++) rdata[q] = irq(q);
        12'h010: for (q = 0; q < NumQueues; q++) rdata[q] = fifo[q].size() != 0;
        12'h014: rdata = '0;  // no pop waits between accesses
        default: err = 1'b1;
      endcase
    end else if (offset < 12'h200) begin
      q = (offset - 12'h100) >> 5;
      if (q >= NumQueues) begin
        err = 1'b1;
      end else begin
        case (offset[4:0])
          5'h00: begin
            if (we) begin
              v           = (qcfg(q) & ~bm) | (wdata & bm);
              en[q]       = v[0];
              cls[q]      = (v[5:4] >= NumClasses) ? 2'(NumClasses - 1) : v[5:4];
              weight[q]   = v[15:8];
              affinity[q] = v[23:16] & 8'((1 << NumCores) - 1);
              high_ie[q]  = v[24];
              low_ie[q]   = v[25];
            end else begin
              rdata = qcfg(q);
            end
          end
          5'h04: begin
            if (we) begin
              v       = ({low[q], high[q]} & ~bm) | (wdata & bm);
              high[q] = v[15:0];
              low[q]  = v[31:16];
            end else begin
              rdata = {low[q], high[q]};
            end
          end
          5'h08: begin
            rdata = {
              12'h0,
              fifo[q].size() >= QueueDepth,
              low_flag[q],
              high_flag[q],
              overflow[q],
              16'(fifo[q].size())
            };
            if (we && be[2]) begin
              if (wdata[16]) overflow[q] = 1'b0;
              if (wdata[17]) high_flag[q] = 1'b0;
              if (wdata[18]) low_flag[q] = 1'b0;
            end
          end
          5'h0c:   rdata = pushed[q];
          5'h10:   rdata = popped[q];
          5'h14:   rdata = dropped[q];
          5'h18: begin
            if (we && be[0]) begin
              if (wdata[0]) begin
                int unsigned prev;
                prev = fifo[q].size();
                fifo[q].delete();
                occupancy_changed(q, prev);
              end
              if (wdata[1]) begin
                pushed[q]  = '0;
                popped[q]  = '0;
                dropped[q] = '0;
              end
            end
          end
          default: err = 1'b1;
        endcase
      end
    end else if ((offset >= 12'h400) && (offset < 12'h400 + 12'(NumCores * 128))) begin
      c = (offset - 12'h400) >> 7;
      pop_block(src, c, offset[6:0], we, rdata, err, dispatch);
    end else begin
      err = 1'b1;
    end
    if (we) rdata = '0;
  endfunction

  // pop block of core c read or written by src
  function void pop_block(int unsigned src, int unsigned c, logic [6:0] off, bit we,
                          output logic [31:0] rdata, output bit err, output bit dispatch);
    int unsigned q;
    bit          own;
    bit          pop;
    bit          directed;
    rdata    = '0;
    err      = 1'b0;
    dispatch = 1'b0;
    own      = (src == c);
    pop      = (off == 7'h00) || (off == 7'h04) || ((off >= 7'h20) && (off < 7'h60));
    directed = off >= 7'h20;
    q        = directed ? ((off - 7'h20) >> 2) % 8 : 0;
    if (((off >= 7'h10) && (off < 7'h20)) || (off >= 7'h60)) begin
      err = 1'b1;
      return;
    end
    if (directed && (q >= NumQueues) && (!own || we)) begin
      err = 1'b1;
      return;
    end
    if (we) return;
    if (off == 7'h08) begin
      rdata = pop_hi[c];
      return;
    end
    if (off == 7'h0c) begin
      rdata = {21'b0, pop_queue[c], 5'b0, pop_result[c]};
      return;
    end
    if (!own) begin
      rdata = Empty;
      return;
    end
    // a try-pop of the block's own core
    if (directed) begin
      if ((q >= NumQueues) || !en[q] || !affinity[q][c]) begin
        err            = 1'b1;
        pop_result[c]  = ResError;
        pop_queue[c]   = 3'(q);
        queue_known[c] = 1'b1;
        return;
      end
      if (fifo[q].size() == 0) begin
        rdata          = Empty;
        pop_result[c]  = ResEmpty;
        queue_known[c] = 1'b0;
        return;
      end
      rdata = take(c, q);
      return;
    end
    if (best_class(c) == NumClasses) begin
      rdata          = Empty;
      pop_result[c]  = ResEmpty;
      queue_known[c] = 1'b0;
      return;
    end
    dispatch = 1'b1;
  endfunction
endclass
