// dma_test_overlap_err: an error in the second of two overlapping descriptors. Each round
// pushes three descriptors back to back on one channel: A (fabric to scratchpad, 256 bytes to
// 2 KiB, no fault), B (16 to 96 bytes with one fault, the kinds in turn: a fabric read
// answered SLVERR or DECERR and a scratchpad write answered err, both with B fabric to
// scratchpad, so that B is loaded while A's writes drain, DMA document, Descriptor sequencing
// and overlap; a scratchpad read answered err and a fabric write answered SLVERR or DECERR,
// which that document runs one descriptor at a time) and C (fabric to scratchpad, 256 bytes,
// no fault: it may be loaded behind B and then rolled back by B's error). Expected: A's entry
// OK, B's entry READ_ERROR or WRITE_ERROR by its fault (the model, from the error regions),
// the entries in push order with their tags, one event each; after B's entry the channel is
// STOPPED with ERROR set, no entry waits and QUEUED is 1 (C, in the FIFO or rolled back:
// Registers, CH_STATUS); after RESTART C ends OK. Faulty areas are used once: B's sources lie
// in the upper half of the source areas (A and C read the lower half), B's destinations in a
// fabric area of their own or in the last scratchpad slot, kept for them; each in a 128-byte
// piece of its own. Channels take the rounds in turn.
class dma_test_overlap_err extends dma_test;
  localparam logic [31:0] ErrFabDst = 32'h80C0_0000;
  localparam int unsigned Piece = 128;
  // the model's entry bits (bit 2 * status + REGION)
  localparam int OkBit = 1 << (2 * dma_regs::StatusOk);
  localparam int RdErrBit = 1 << (2 * dma_regs::StatusReadError);
  localparam int WrErrBit = 1 << (2 * dma_regs::StatusWriteError);
  int unsigned rounds = 12;
  int unsigned kinds[4];
  int unsigned stopped_ok;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(dma_cfg cfg);
    cfg.same_class        = 1'b1;
    cfg.reg_rsp_ready_pct = 100;
    cfg.lat_min           = 20;
    cfg.lat_max           = 100;
    cfg.ready_pct         = 90;
    cfg.gap_pct           = 5;
    cfg.spm_gnt_pct       = 85;
    cfg.pct_cross         = 0;
  endfunction

  // B of round r with fault kind k: 0 fabric read, 1 scratchpad read, 2 fabric write, 3
  // scratchpad write; piece n of its kind's area.
  function dma_desc make_b(dma_env env, int unsigned ch, int unsigned k, int unsigned n);
    dma_desc     d;
    logic [31:0] piece;
    d            = new();
    d.ch         = ch;
    d.rows       = 1;
    d.len        = $urandom_range(96, 16);
    d.src_stride = 0;
    d.dst_stride = 0;
    case (k)
      0: begin
        piece = dma_env::FabSrc + dma_env::FabSrcBytes / 2 + n * Piece;
        d.src = piece + $urandom_range(Piece - d.len);
      end
      1: begin
        piece = dl_pkg::SpmBase + ch * env.src_part + env.src_part / 2 + n * Piece;
        d.src = piece + $urandom_range(Piece - d.len);
      end
      3: d.src = dma_env::FabSrc + $urandom_range(4096);  // fabric to scratchpad
      default: begin
        // a fabric write error: a scratchpad source of the lower half
        d.src = dl_pkg::SpmBase + ch * env.src_part + $urandom_range(env.src_part / 4);
      end
    endcase
    case (k)
      2: begin
        piece = ErrFabDst + n * Piece;
        d.dst = piece + $urandom_range(Piece - d.len);
      end
      3: begin
        piece = dl_pkg::SpmBase + env.cfg.spm_bytes / 2 +
                (env.spm_slot_busy.size() - 1) * env.spm_slot_bytes + n * Piece;
        d.dst = piece + $urandom_range(Piece - d.len);
      end
      default: begin
        // kinds 0 and 1: a destination of a normal slot, in the scratchpad for a fabric read
        int slot;
        if ((k == 1) && ($urandom_range(1) == 0)) begin
          slot = env.alloc_fab_slot();
          if (slot >= 0) begin
            d.dst  = dma_env::FabDst + slot * dma_env::FabSlotBytes + $urandom_range(4096);
            d.slot = slot;
            env.fab_slot_busy[slot] = 1'b1;
          end
        end else begin
          slot = env.alloc_spm_slot();
          if (slot >= 0) begin
            d.dst  = dl_pkg::SpmBase + env.cfg.spm_bytes / 2 + slot * env.spm_slot_bytes +
                     $urandom_range(env.spm_slot_bytes - d.len);
            d.slot = 1000 + slot;
            env.spm_slot_busy[slot] = 1'b1;
            env.own_spm_slot(slot, int'(ch));
          end
        end
        if (slot < 0) return null;
      end
    endcase
    inject(env, d, k);
    return d;
  endfunction

  // The fault of kind k on a random byte of d's source (kinds 0, 1) or destination (2, 3): the
  // fabric beat or scratchpad word holding it answers an error, for the rest of the test.
  function void inject(dma_env env, dma_desc d, int unsigned k);
    bit          rd;
    logic [31:0] a;
    rd = (k < 2);
    a  = (rd ? d.src : d.dst) + $urandom_range(d.len - 1);
    if (k % 2 == 0) begin
      logic [63:0] lo;
      logic [1:0]  resp;
      lo   = env.axi_addr(a) & ~64'(env.cfg.beat_bytes - 1);
      resp = $urandom_range(1) ? 2'b10 : 2'b11;
      foreach (env.mem[ch]) begin
        void'(env.mem[ch].add_error(lo, lo + 64'(env.cfg.beat_bytes), resp, -1, rd, !rd));
      end
      env.model.add_error(2, longint'(lo), longint'(lo) + 1, rd, !rd);
      d.fault = $sformatf("%s %s at %h", rd ? "read" : "write", (resp == 2'b10) ? "SLVERR" :
                          "DECERR", lo);
    end else begin
      int unsigned w;
      w = (a - dl_pkg::SpmBase) >> 2;
      env.spm.add_error(w, w + 1, rd, !rd);
      env.model.add_error(1, longint'(4 * w), longint'(4 * w + 4), rd, !rd);
      d.fault = $sformatf("%s scratchpad err at word %0d", rd ? "read" : "write", w);
    end
    env.errs_injected++;
  endfunction

  // Takes the next entry of ch, waiting for it.
  task take(dma_env env, int unsigned ch);
    bit          took;
    int unsigned waited;
    took   = 1'b0;
    waited = 0;
    while (!took && (waited < 20000)) begin
      env.poll(ch, took);
      if (!took) begin
        env.wait_cycles(4);
        waited += 4;
      end
    end
    env.rpt.check(took, $sformatf("channel %0d: no completion entry in %0d cycles", ch, waited));
  endtask

  task push_one(dma_env env, dma_desc d, string which);
    bit ok;
    env.push_fast(d, ok);
    env.rpt.check(ok, $sformatf("push of %s refused: %s", which, d.sprint()));
  endtask

  virtual task body(dma_env env);
    int unsigned last_slot;
    int unsigned used[4];
    env.auto_restart         = 1'b0;
    env.reg_drv.back_to_back = 1'b1;
    last_slot                = env.spm_slot_busy.size() - 1;
    env.spm_slot_busy[last_slot] = 1'b1;
    rounds = (env.cfg.spm_bytes >= 32768) ? 16 : 8;
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned ch;
      int unsigned k;
      int unsigned n;
      dma_desc     a;
      dma_desc     b;
      dma_desc     c;
      int unsigned a_len;
      dma_regs::ch_status_t st;
      ch = r % env.cfg.channels;
      k  = r % 4;
      n  = used[k]++;
      env.own_spm_slot(last_slot, int'(ch));
      a_len = $urandom_range(2048, 256);
      if (a_len > env.spm_slot_bytes - 16) a_len = env.spm_slot_bytes - 16;
      a = null;
      while (a == null) begin
        a = env.gen_stream_desc(ch, 0, a_len, 1'b0, 256, 50);
        if (a == null) env.wait_cycles(10);
      end
      b = null;
      while (b == null) begin
        b = make_b(env, ch, k, n);
        if (b == null) env.wait_cycles(10);
      end
      c = null;
      while (c == null) begin
        c = env.gen_stream_desc(ch, 0, 256, 1'b0, 256, 50);
        if (c == null) env.wait_cycles(10);
      end
      push_one(env, a, "A");
      push_one(env, b, "B");
      push_one(env, c, "C");
      kinds[k]++;
      // the round's shape as the model sees it: A and C only OK, B only its error
      env.rpt.check((env.model.pending(ch) == 3) && (env.model.expected_mask(ch, 0) == OkBit) &&
                    (env.model.expected_mask(ch, 1) == ((k < 2) ? RdErrBit : WrErrBit)) &&
                    (env.model.expected_mask(ch, 2) == OkBit),
                    $sformatf("round %0d: the model expects %s / %s / %s", r,
                              env.model.describe(ch, 0), env.model.describe(ch, 1),
                              env.model.describe(ch, 2)));
      // A, then B: the model checks each entry (status, REGION, tag) in push order
      take(env, ch);
      env.rpt.check(a.status == dma_regs::StatusOk,
                    $sformatf("round %0d: A ended %0d, B (%s) after it: %s", r, a.status,
                              b.fault, a.sprint()));
      take(env, ch);
      env.rpt.check(b.status == ((k < 2) ? dma_regs::StatusReadError :
                                            dma_regs::StatusWriteError),
                    $sformatf("round %0d: B ended %0d: %s", r, b.status, b.sprint()));
      // stopped after the error; C waits without an entry
      env.wait_cycles(20);
      env.regs.status(env.chan_src(ch), ch, st);
      env.rpt.check(st.stopped && st.error && (st.done_count == 0) && (st.queued == 1),
                    $sformatf("round %0d: channel %0d after B's error entry: CH_STATUS %p", r,
                              ch, st));
      if (st.stopped && st.error && (st.done_count == 0) && (st.queued == 1)) stopped_ok++;
      env.regs.cmd(env.chan_src(ch), ch, dma_regs::CmdRestart | dma_regs::CmdClearFlags);
      env.restarts++;
      take(env, ch);
      env.rpt.check(c.status == dma_regs::StatusOk,
                    $sformatf("round %0d: C ended %0d after the restart: %s", r, c.status,
                              c.sprint()));
    end
  endtask

  virtual function void check(dma_env env);
    super.check(env);
    $display("%s", $sformatf({"overlap_err: %0d rounds (faults: fabric read %0d, scratchpad ",
                              "read %0d, fabric write %0d, scratchpad write %0d); stopped ",
                              "with C waiting after B %0d"}, rounds, kinds[0], kinds[1],
                             kinds[2], kinds[3], stopped_ok));
    env.rpt.check(env.done == 3 * rounds, $sformatf("%0d entries for %0d rounds", env.done,
                                                    rounds));
    env.rpt.check(env.status_count[1] == 2 * rounds, $sformatf("%0d OK entries for %0d rounds",
                                                               env.status_count[1], rounds));
  endfunction
endclass
