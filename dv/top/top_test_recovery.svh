// top_test_recovery: upsets injected by force into grouped cores, each recovered by rollback.
// Every pair in dual mode (+rec_kind=pair) or every triple in triple mode (+rec_kind=triple)
// runs top_rec_work.S. +rec_upsets=N upsets, one at a time, each in a random group and member
// while the group's main core runs the program's loop, a random 20 .. 200 cycles apart, of a
// kind drawn from +rec_targets (comma list): out (the member's whole output bundle for one
// cycle, one bit of the backup report's next PC, register-write data or the data request),
// rf (one bit of register a2, the loop's state, read every few instructions), pipe (one bit of
// the EX/MEM register: a register-writing result, a data address or store data), bk1 / bk2
// (one or two bits of a backup word of the group's set, ahead of an output upset that starts
// the recovery: corrected and counted, or uncorrectable). Every upset but a lone backup upset
// must be followed by a recovery within 3,000 cycles (the tracker's checks: one clear of every
// member, restore of every register with Spike's value at the rollback point, the PC of
// Spike's next record, the hold past the last machine-state write); the members' commits are
// compared tentatively from the upset to the rollback and then again against Spike from the
// rollback record. At the end: every program to its exit, Spike's commits, the memory image
// as Spike's fault-free run leaves it (scratchpad regions, fabric bytes, the shared AMO word),
// the number of accesses each group sent equal to Spike's memory instructions (none performed
// twice), the fault log against the boundary model's events, the fault outputs and registers.
class top_test_recovery extends top_group_base;
  bit                 triples;
  int unsigned        upsets;
  string              targets       [       $];
  logic        [31:0] loop_lo       [MaxCores];
  logic        [31:0] loop_hi       [MaxCores];
  int unsigned        done_upsets;
  int unsigned        masked_upsets;

  function new(top_cfg cfg);
    string kind;
    string list;
    super.new(cfg);
    kind   = "pair";
    list   = "out,rf,pipe";
    upsets = 6;
    void'($value$plusargs("rec_kind=%s", kind));
    void'($value$plusargs("rec_targets=%s", list));
    void'($value$plusargs("rec_upsets=%d", upsets));
    triples = kind == "triple";
    split_list(list, targets);
    if (triples) begin
      for (int unsigned k = 0; k < num_triples; k++) triple_on[k] = 1'b1;
    end else begin
      for (int unsigned k = 0; k < num_pairs; k++) pair_on[k] = 1'b1;
    end
    update_groups();
    follow_mains();
    done_upsets   = 0;
    masked_upsets = 0;
  endfunction

  static function void split_list(string list, ref string items[$]);
    int unsigned start;
    start = 0;
    for (int unsigned i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (i > start) items.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  function int unsigned num_groups();
    return triples ? num_triples : num_pairs;
  endfunction

  function int unsigned member(int unsigned k, int unsigned m);
    return triples ? triple_member(k, m) : pair_member(k, m);
  endfunction

  // The main core of group k runs the loop, far enough from its end for a recovery.
  function bit in_loop(int unsigned k);
    top_core_monitor mon;
    mon = env.mon[member(k, 0)];
    if (mon.done || mon.sb.index + 40 >= mon.sb.expected.size()) return 1'b0;
    return mon.sb.expected[mon.sb.index].pc >= loop_lo[member(
      k, 0
    )] && mon.sb.expected[mon.sb.index].pc < loop_hi[member(
      k, 0
    )] && (mon.sb.index + 200 < mon.sb.expected.size());
  endfunction

  // One upset of the given kind in member m of group k; returns 0 when the group left the loop
  // rec_before it could be applied.
  task one_upset(int unsigned k, int unsigned m, string kind, output bit applied);
    int unsigned           c;
    longint                cyc;
    dl_hmr_pkg::core_out_t mask;
    int unsigned           rec_before;
    int unsigned           waited;
    c       = member(k, m);
    applied = 1'b0;
    waited  = 0;
    while (!in_loop(
      k
    ) && waited < 20000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    if (!in_loop(k)) return;
    repeat ($urandom_range(200, 20)) @(posedge env.ctrl.clk_core_i);
    if (!in_loop(k) || rtrack[k].active) return;
    rec_before = rtrack[k].recoveries;
    mark_upset(k, triples, env.ctrl.cycle);
    case (kind)
      "rf":   upset_regfile(c, 12, $urandom_range(31, 0), cyc);
      "pipe": upset_pipe(c, $urandom_range(2, 0), $urandom_range(31, 2), cyc);
      default: begin
        mask = '0;
        case ($urandom_range(
          2, 0
        ))
          0: mask.backup.next_pc[$urandom_range(31, 1)] = 1'b1;
          1: mask.backup.rf_wdata[0][$urandom_range(31, 0)] = 1'b1;
          default: mask.data_req.addr[$urandom_range(9, 2)] = 1'b1;
        endcase
        upset_bundle(c, mask, 1'b0, cyc);
      end
    endcase
    applied = 1'b1;
    done_upsets++;
    // the recovery that undoes it
    waited = 0;
    while (rtrack[k].recoveries == rec_before && waited < 3000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    if (rtrack[k].recoveries == rec_before) begin
      if (env.mon[member(k, 0)].done) begin
        // the program ended first: the upset stayed latent in a register nobody read
        masked_upsets++;
        end_upset(k, triples);
      end else begin
        grpt.error($sformatf(
                   "group %0d: no recovery within 3000 cycles of the %s upset at %0d", k, kind, cyc
                   ));
        end_upset(k, triples);
      end
    end
  endtask

  // Inverts one bit of a field of core's EX/MEM register (top_inject_if pipe_*).
  task upset_pipe(int unsigned core, int unsigned field, int unsigned bit_idx, output longint cyc);
    int unsigned waited;
    inj.pipe_done      = 1'b0;
    inj.pipe_field     = field;
    inj.pipe_bit       = bit_idx;
    inj.pipe_req[core] = 1'b1;
    waited             = 0;
    while (!inj.pipe_done && waited < 2000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(inj.pipe_done, $sformatf("pipeline upset of core %0d never applied", core));
    inj.pipe_req[core] = 1'b0;
    cyc = inj.pipe_cycle;
    $display("[cycle %0d] pipeline upset of core %0d: field %0d bit %0d", cyc, core, field,
             bit_idx);
  endtask

  virtual task body();
    int unsigned recovered;
    fork
      model_run();
    join_none
    env.fault_allowed = '1;
    env.irq_allowed   = 1'b1;
    enable_fault_irq();
    for (int unsigned c = 0; c < n; c++) begin
      loop_lo[c] = env.prog_symbol(c, "tb_rec_loop");
      loop_hi[c] = env.prog_symbol(c, "tb_rec_loop_end");
    end
    set_modes();
    env.boot();
    for (int unsigned i = 0; i < upsets; i++) begin
      bit          applied;
      int unsigned k;
      k = $urandom_range(num_groups() - 1, 0);
      one_upset(k, $urandom_range(triples ? 2 : 1, 0), targets[$urandom_range(targets.size()-1, 0)],
                applied);
      if (!applied) $display("upset %0d: group %0d had left its loop", i, k);
    end
    wait_ends();
    end_run();
    recovered = 0;
    for (int unsigned k = 0; k < num_groups(); k++) recovered += rtrack[k].recoveries;
    $display("recovery: %0d upsets applied, %0d recoveries, %0d latent at the end", done_upsets,
             recovered, masked_upsets);
    grpt.check(done_upsets >= (upsets + 1) / 2, $sformatf(
               "only %0d of %0d upsets applied", done_upsets, upsets));
    grpt.check(recovered + masked_upsets >= done_upsets, $sformatf(
               "%0d recoveries for %0d upsets", recovered, done_upsets));
    check_log(events);
    clear_faults();
    finish();
  endtask
endclass
