// top_group_base: the common part of the grouping, upset and mode-register tests: the test's own
// model of the redundancy unit, from the redundancy unit's document: membership (pair k = (k,
// k + N/2), triple k = (k, k + N/3, k + 2N/3), the lowest core is the main core), the registers
// of page PageHmr, and a per-cycle check of the unit's boundary (top_inject_if, sampled just
// after each rising clk_core edge): every member receives its main slot's input bundle bit for
// bit and runs on the main core's gated clock, an independent core its own slot's; a helper's
// slot is idle, an independent core's slot carries its bundle; a triple's main slot carries the
// bitwise majority (computed here), a differing member is flagged and its first flag since the
// mode write is a FaultTripleOutvote event; two differing members (two flagged in one cycle, or
// a new flag while another member is outvoted) gate the triple like a mismatching pair in that
// cycle (MULTI) and hold it from the next; a pair's main slot carries the main core's bundle,
// where the bundles differ or the pair is held no fetch, kill, flush or debug handshake leaves
// and a data request that leaves is cancelled, where the request fields differ or it is held no
// data request leaves, nothing reaches the scratchpad uncancelled, the register bus or the
// fabric; the first difference is a FaultDualMismatch event, the pair is held from the next
// cycle and its cores commit nothing; the fault outputs and the host interrupt follow the
// events with the top-level document's latencies. Helpers run their main core's program: their
// monitors compare with its Spike trace, and their commits equal the main core's in every cycle.
// The rapid recovery unit's sequences are followed by one tracker per group slot (its
// controller model over DPI); an outvoted triple member that the recovery unit holds alone
// receives its main slot's bundle except the fetch and data response valids.
// A test sets the modes (set_modes, before FETCH_EN, while every BOOT_ADDR holds its reset value
// so helpers have the main core's), runs, and ends through end_run and finish: exit values,
// Spike, memory of every program that ran, the shared AMO word, the unit's registers and log
// against the model; finish ends the simulation (the base run's end checks are not for groups).
class top_group_base extends top_test_base;
  static virtual top_inject_if inj;

  localparam int unsigned MaxCores = dl_pkg::MaxCores;
  localparam int unsigned MaxSlots = dl_pkg::MaxCores / 2;
  localparam int unsigned OutBits = $bits(dl_hmr_pkg::core_out_t);

  // Register offsets and fields of page PageHmr (redundancy unit document, Registers).
  localparam logic [11:0] HmrId = 12'h000;
  localparam logic [11:0] HmrConfig = 12'h004;
  localparam logic [11:0] HmrGroupStatus = 12'h008;
  localparam logic [11:0] HmrPairMode0 = 12'h010;
  localparam logic [11:0] HmrTripleMode0 = 12'h020;
  localparam logic [11:0] HmrFaultStatus = 12'h040;
  localparam logic [11:0] HmrFaultHead = 12'h044;
  localparam logic [11:0] HmrFaultStamp = 12'h048;
  localparam logic [11:0] HmrFaultPop = 12'h04C;
  localparam logic [11:0] HmrFaultOut = 12'h050;
  localparam logic [11:0] HmrFaultCode = 12'h054;
  localparam logic [11:0] HmrIrqEnable = 12'h058;
  localparam logic [31:0] HmrIdValue = 32'h444C_484D;
  localparam int unsigned DefaultLogDepth = 8;
  // cluster control: host interrupt status and enable (registers document, page 0x0)
  localparam logic [11:0] CtrlIrqStatus = 12'h030;
  localparam logic [11:0] CtrlIrqEnable = 12'h034;
  // fault codes (dl_fault_e)
  localparam logic [3:0] CodeDual = 4'd1;
  localparam logic [3:0] CodeTriple = 4'd2;
  localparam logic [3:0] CodeReject = 4'd7;

  typedef logic [OutBits-1:0] out_bits_t;

  typedef struct {
    logic [3:0] code;
    int unsigned core;
    int unsigned group;
    bit          multi;
    longint      cycle;
    int unsigned slack;  // the log's stamp may lie up to this many cycles after cycle
    logic [2:0]  members;  // triple events: the members flagged in the event's cycle
  } fault_rec_t;

  dl_common_tb_pkg::dl_tb_report grpt;
  int unsigned                   n;
  int unsigned                   num_pairs;
  int unsigned                   num_triples;
  // modes as the test requested them (accepted ones), and the membership they give
  bit                            pair_on     [MaxSlots];
  bit                            triple_on   [MaxSlots];
  int unsigned                   main_of     [MaxCores];
  bit                            grouped     [MaxCores];
  bit                            helper      [MaxCores];
  // per core: expected to reach its program's exit; trace free of the lockstep and Spike
  // comparison from free_from on (a core whose register file was upset)
  bit                            ends        [MaxCores];
  longint                        free_from   [MaxCores];
  // model of the unit
  bit                            model_on;
  bit                            held        [MaxSlots];
  longint                        held_from   [MaxSlots];
  bit                            held_t      [MaxSlots];
  longint                        held_t_from [MaxSlots];
  logic                   [ 2:0] outvoted    [MaxSlots];
  fault_rec_t                    events      [$];
  longint                        fault_first [MaxSlots];
  logic                   [ 3:0] fault_code1 [MaxSlots];
  bit                            fault_clear [MaxSlots];
  bit                            irq_enabled;
  bit                            outputs_settling;
  longint                        irq_since;
  longint                        mismatch_cycles;
  longint                        gated_cycles;
  longint                        cycles_checked;
  int unsigned                   log_depth;
  // what the main slot of a pair carried in the cycle of its mismatch
  bit                            ev_slot_valid [MaxSlots];
  bit                            ev_slot_cancel[MaxSlots];
  bit                            ev_spm_valid  [MaxSlots];
  logic                  [MaxCores-1:0] prev_reg_valid;
  logic                  [MaxCores-1:0] prev_fab_valid;
  // rapid recovery: one tracker per group slot; a triple re-synchronizes at once on an outvote
  // unless the test defers it (the policy bit of the recovery unit)
  top_recovery_model             rmodel;
  top_recovery_track             rtrack        [MaxSlots];
  bit                            resync_defer  [MaxSlots];
  // this cycle's compare of each group: members differ, two members differ (triple)
  bit                            cyc_mismatch  [MaxSlots];
  bit                            cyc_nomaj     [MaxSlots];
  logic                  [ 2:0]  cyc_flags     [MaxSlots];  // triple members that differ
  // per slot: data accesses that left the slot (scratchpad granted and not cancelled,
  // register-bus and fabric requests accepted) and those still waiting for their response
  longint                        acc_left      [MaxCores];
  int                            acc_pending   [MaxCores];
  // a test that sets it has check_log compare the MEMBERS field of every triple event too
  bit                            check_members;

  function new(top_cfg cfg);
    super.new(cfg);
    grpt        = new("hmr_model");
    n           = cfg.num_cores;
    num_pairs   = n / 2;
    num_triples = n / 3;
    log_depth   = DefaultLogDepth;
    model_on    = 1'b0;
    irq_enabled = 1'b0;
    outputs_settling = 1'b0;
    irq_since   = -1;
    mismatch_cycles = 0;
    gated_cycles    = 0;
    cycles_checked  = 0;
    prev_reg_valid  = '0;
    prev_fab_valid  = '0;
    check_members   = 1'b0;
    rmodel          = new(MaxSlots);
    top_recovery_track::spm_bytes = cfg.spm_bytes;
    for (int unsigned g = 0; g < MaxSlots; g++) begin
      pair_on[g]     = 1'b0;
      triple_on[g]   = 1'b0;
      held[g]        = 1'b0;
      held_from[g]   = -1;
      held_t[g]      = 1'b0;
      held_t_from[g] = -1;
      outvoted[g]    = 3'b000;
      fault_first[g] = -1;
      fault_code1[g] = 4'd0;
      fault_clear[g] = 1'b0;
      rtrack[g]      = new(g, grpt, rmodel);
      cyc_mismatch[g] = 1'b0;
      cyc_nomaj[g]    = 1'b0;
      cyc_flags[g]    = 3'b000;
      resync_defer[g] = 1'b0;
    end
    for (int unsigned c = 0; c < MaxCores; c++) begin
      ends[c]      = c < n;
      free_from[c] = -1;
      acc_left[c]  = 0;
      acc_pending[c] = 0;
    end
    update_groups();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Membership (redundancy unit document, Groups)
  // ---------------------------------------------------------------------------------------------

  function int unsigned pair_member(int unsigned k, int unsigned m);
    return k + m * (n / 2);
  endfunction

  function int unsigned triple_member(int unsigned k, int unsigned m);
    return k + m * (n / 3);
  endfunction

  function logic [7:0] pair_mask(int unsigned k);
    return (8'(1) << pair_member(k, 0)) | (8'(1) << pair_member(k, 1));
  endfunction

  function logic [7:0] triple_mask(int unsigned k);
    return (8'(1) << triple_member(k, 0)) | (8'(1) << triple_member(k, 1))
         | (8'(1) << triple_member(k, 2));
  endfunction

  // Core c belongs to an enabled pair.
  function bit in_pair(int unsigned c);
    return (c < 2 * num_pairs) && pair_on[c % num_pairs];
  endfunction

  // Core c belongs to an enabled triple.
  function bit in_triple(int unsigned c);
    return (c < 3 * num_triples) && triple_on[c % num_triples];
  endfunction

  function void update_groups();
    for (int unsigned c = 0; c < MaxCores; c++) begin
      main_of[c] = c;
      grouped[c] = 1'b0;
      helper[c]  = 1'b0;
    end
    for (int unsigned k = 0; k < num_pairs; k++) begin
      if (!pair_on[k]) continue;
      for (int unsigned m = 0; m < 2; m++) begin
        main_of[pair_member(k, m)] = k;
        grouped[pair_member(k, m)] = 1'b1;
        helper[pair_member(k, m)]  = m > 0;
      end
    end
    for (int unsigned k = 0; k < num_triples; k++) begin
      if (!triple_on[k]) continue;
      for (int unsigned m = 0; m < 3; m++) begin
        main_of[triple_member(k, m)] = k;
        grouped[triple_member(k, m)] = 1'b1;
        helper[triple_member(k, m)]  = m > 0;
      end
    end
  endfunction

  // GROUP_STATUS from the model: [7:0] cores in a group, [15:8] helpers, [23:16] held cores.
  function logic [31:0] group_status();
    logic [31:0] v;
    v = '0;
    for (int unsigned c = 0; c < n; c++) begin
      if (grouped[c]) v[c] = 1'b1;
      if (helper[c]) v[8+c] = 1'b1;
    end
    for (int unsigned k = 0; k < num_pairs; k++) begin
      if (pair_on[k] && held[k]) v[23:16] |= pair_mask(k);
    end
    for (int unsigned k = 0; k < num_triples; k++) begin
      if (triple_on[k] && held_t[k]) v[23:16] |= triple_mask(k);
    end
    return v;
  endfunction

  // Helpers run their main core's program: their monitors compare with the main core's Spike
  // trace and end at its tohost.
  function void follow_mains();
    for (int unsigned c = 0; c < n; c++) begin
      string       base;
      logic [31:0] tohost;
      if (!helper[c]) continue;
      base   = $sformatf("%s/core%0d", cfg.prog, main_of[c]);
      tohost = env.read_tohost({base, ".plusargs"});
      env.mon[c].close();
      env.mon[c] = new(c, top_vifs::trace[c], env.ctrl, tohost, cfg.spm_shared(),
                       {base, ".exp"}, $sformatf("%s/core%0d.rtl.log", cfg.out, c));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register access through the slave port
  // ---------------------------------------------------------------------------------------------

  task hmr_read(logic [11:0] offset, output logic [31:0] value, input logic [1:0] want = 2'b00);
    logic [1:0] resp;
    env.host.read32(cfg.slv_reg(dl_pkg::PageHmr, offset), value, resp);
    grpt.check(resp === want, $sformatf("PageHmr +%h read: response %0d, expected %0d", offset,
                                        resp, want));
  endtask

  task hmr_write(logic [11:0] offset, logic [31:0] value, input logic [1:0] want = 2'b00);
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(dl_pkg::PageHmr, offset), value, resp);
    grpt.check(resp === want, $sformatf("PageHmr +%h write %h: response %0d, expected %0d",
                                        offset, value, resp, want));
  endtask

  task hmr_expect(string name, logic [11:0] offset, logic [31:0] want,
                  logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] value;
    hmr_read(offset, value);
    grpt.check((value & mask) === (want & mask),
               $sformatf("%s reads %h, expected %h (mask %h)", name, value, want, mask));
  endtask

  // A register write of any page through the slave port, expected OKAY.
  task host_write(dl_pkg::dl_page_e page, logic [11:0] offset, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(page, offset), value, resp);
    grpt.check(resp === 2'b00, $sformatf("page %0d +%h write: response %0d", page, offset, resp));
  endtask

  task ctrl_write(logic [11:0] offset, logic [31:0] value);
    logic [1:0] resp;
    env.host.write32(cfg.slv_reg(dl_pkg::PageClusterCtrl, offset), value, resp);
    grpt.check(resp === 2'b00, $sformatf("cluster control +%h write: response %0d", offset, resp));
  endtask

  // Writes the mode register of every group the test turned on (accepted: nothing overlaps),
  // reads them back and GROUP_STATUS, then starts the per-cycle model.
  task set_modes();
    update_groups();
    for (int unsigned k = 0; k < num_pairs; k++) begin
      if (pair_on[k]) hmr_write(HmrPairMode0 + 12'(4 * k), 32'h1);
    end
    for (int unsigned k = 0; k < num_triples; k++) begin
      if (triple_on[k]) hmr_write(HmrTripleMode0 + 12'(4 * k), 32'h1);
    end
    // the new modes take effect in the cycle after each write
    repeat (2) @(posedge env.ctrl.clk_core_i);
    model_on = 1'b1;
    check_mode_regs("after the mode writes");
  endtask

  // PAIR_MODE / TRIPLE_MODE (EN and ACTIVE of an active group, HELD, OUTVOTED) and GROUP_STATUS
  // against the model.
  task check_mode_regs(string when);
    for (int unsigned k = 0; k < num_pairs; k++) begin
      hmr_expect($sformatf("PAIR_MODE[%0d] %s", k, when), HmrPairMode0 + 12'(4 * k),
                 32'(pair_on[k]) | (32'(pair_on[k]) << 1) | (32'(pair_on[k] && held[k]) << 16));
    end
    for (int unsigned k = 0; k < num_triples; k++) begin
      hmr_expect($sformatf("TRIPLE_MODE[%0d] %s", k, when), HmrTripleMode0 + 12'(4 * k),
                 32'(triple_on[k]) | (32'(triple_on[k]) << 1) | (32'(outvoted[k]) << 16)
                 | (32'(triple_on[k] && held_t[k]) << 24));
    end
    hmr_expect({"GROUP_STATUS ", when}, HmrGroupStatus, group_status());
  endtask

  // Enables the host interrupt for faults: the unit's IRQ_ENABLE bit 0 and its source in
  // cluster control.
  task enable_fault_irq();
    hmr_write(HmrIrqEnable, 32'h1);
    ctrl_write(CtrlIrqEnable, 32'h1);
    irq_enabled = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Per-cycle model of the unit's boundary
  // ---------------------------------------------------------------------------------------------

  function bit is_free(int unsigned c, longint cyc);
    return (free_from[c] >= 0) && (cyc >= free_from[c]);
  endfunction

  function void add_event(logic [3:0] code, int unsigned core, int unsigned group, bit multi,
                          longint cyc);
    fault_rec_t r;
    r.code  = code;
    r.core  = core;
    r.group = group;
    r.multi = multi;
    r.cycle = cyc;
    r.slack = 0;
    r.members = 3'b000;
    events.push_back(r);
    // a rejected mode request is a software error, not a fault of the group
    if (code != CodeReject) begin
      if (fault_first[group] < 0 || fault_clear[group]) begin
        fault_first[group] = cyc;
        fault_code1[group] = code;
        fault_clear[group] = 1'b0;
      end
      if (irq_enabled && irq_since < 0) irq_since = cyc;
    end
    $display("[cycle %0d] model: fault event code %0d core %0d group %0d multi %0d", cyc, code,
             core, group, multi);
  endfunction

  // The slot's bundle against the expectation, data_cancel compared only with a request.
  function void compare_slot(int unsigned s, dl_hmr_pkg::core_out_t got,
                             dl_hmr_pkg::core_out_t want, string what, longint cyc);
    dl_hmr_pkg::core_out_t g;
    dl_hmr_pkg::core_out_t w;
    g = got;
    w = want;
    if (!w.data_req_valid) begin
      g.data_cancel = 1'b0;
      w.data_cancel = 1'b0;
    end
    if (g !== w) begin
      string f;
      f = "";
      if (g.fetch_req_valid !== w.fetch_req_valid) f = {f, " fetch_req_valid"};
      if (g.fetch_req !== w.fetch_req) f = {f, " fetch_req"};
      if (g.fetch_kill !== w.fetch_kill) f = {f, " fetch_kill"};
      if (g.icache_flush !== w.icache_flush) f = {f, " icache_flush"};
      if (g.data_req_valid !== w.data_req_valid) f = {f, " data_req_valid"};
      if (g.data_req !== w.data_req) f = {f, " data_req"};
      if (g.data_cancel !== w.data_cancel) f = {f, " data_cancel"};
      if (g.backup !== w.backup) f = {f, " backup"};
      if (g.sleep !== w.sleep || g.wake !== w.wake) f = {f, " sleep/wake"};
      grpt.error($sformatf("cycle %0d: slot %0d (%s) differs in%s: carries %h, expected %h", cyc,
                           s, what, f, out_bits_t'(got), out_bits_t'(want)));
    end
  endfunction

  function void check_cycle(longint cyc);
    cycles_checked++;
    // fan-out and clocks; an outvoted member held alone by the recovery unit gets no fetch or
    // data response valid at its ports (the tracker checks those), whether the cluster drops it
    // before or after the core_in name
    for (int unsigned c = 0; c < n; c++) begin
      int unsigned          src;
      dl_hmr_pkg::core_in_t got_in;
      dl_hmr_pkg::core_in_t want_in;
      src     = grouped[c] ? main_of[c] : c;
      got_in  = inj.core_in[c];
      want_in = inj.slot_in[src];
      if (held_alone(c)) begin
        got_in.fetch_rsp_valid  = 1'b0;
        got_in.data_rsp_valid   = 1'b0;
        want_in.fetch_rsp_valid = 1'b0;
        want_in.data_rsp_valid  = 1'b0;
      end
      if (got_in !== want_in) begin
        grpt.error($sformatf("cycle %0d: core %0d input bundle differs from slot %0d's", cyc, c,
                             src));
      end
      if (helper[c] && !is_free(c, cyc) && !is_free(main_of[c], cyc)) begin
        if (inj.core_clk[c] !== inj.core_clk[main_of[c]]) begin
          grpt.error($sformatf("cycle %0d: core %0d gated clock differs from core %0d's", cyc, c,
                               main_of[c]));
        end
        if (top_vifs::trace[c].trace !== top_vifs::trace[main_of[c]].trace) begin
          grpt.error($sformatf("cycle %0d: core %0d commits differ from main core %0d's", cyc, c,
                               main_of[c]));
        end
      end
      if (helper[c] && (inj.slot_out[c] !== '0)) begin
        grpt.error($sformatf("cycle %0d: helper slot %0d not idle", cyc, c));
      end
      if (!grouped[c]) compare_slot(c, inj.slot_out[c], inj.core_out[c], "independent", cyc);
      // only a member of a group is ever held (checked against the model in check_pair and
      // check_triple)
      if (!in_pair(c) && !in_triple(c) && (inj.core_hold[c] !== 1'b0)) begin
        grpt.error($sformatf("cycle %0d: core %0d held outside a group", cyc, c));
      end
    end
    if (!inj.core_clk[0]) gated_cycles++;
    count_accesses();
    for (int unsigned k = 0; k < MaxSlots; k++) begin
      cyc_mismatch[k] = 1'b0;
      cyc_nomaj[k]    = 1'b0;
      cyc_flags[k]    = 3'b000;
      if (!group_active(k)) continue;
      case (rtrack[k].poll_release(cyc, inj))
        1: on_release(k);
        2: begin
          // no rollback: the triple runs on from where it was held
          held_t[k] = 1'b0;
          held[k]   = 1'b0;
        end
        default: ;
      endcase
    end
    for (int unsigned k = 0; k < num_triples; k++) begin
      if (triple_on[k]) check_triple(k, cyc);
    end
    for (int unsigned k = 0; k < num_pairs; k++) begin
      if (pair_on[k]) check_pair(k, cyc);
    end
    for (int unsigned k = 0; k < MaxSlots; k++) begin
      if (group_active(k)) step_recovery(k, cyc);
    end
    check_fault_outputs(cyc);
    prev_reg_valid = inj.reg_req_valid;
    prev_fab_valid = inj.fab_req_valid;
  endfunction

  // Accesses that leave each slot this cycle, and the uncached ones still unanswered.
  function void count_accesses();
    for (int unsigned s = 0; s < n; s++) begin
      if (inj.spm_req_valid[s] === 1'b1 && inj.spm_gnt[s] === 1'b1 && inj.spm_cancel[s] !== 1'b1)
        acc_left[s]++;
      if (inj.reg_req_valid[s] === 1'b1 && inj.reg_req_ready[s] === 1'b1) begin
        acc_left[s]++;
        acc_pending[s]++;
      end
      if (inj.fab_req_valid[s] === 1'b1 && inj.fab_gnt[s] === 1'b1) begin
        acc_left[s]++;
        acc_pending[s]++;
      end
      if (inj.reg_rsp_valid[s] === 1'b1) acc_pending[s]--;
      if (inj.fab_rsp_valid[s] === 1'b1) acc_pending[s]--;
    end
  endfunction

  // Memory instructions in a Spike trace (loads, stores, AMOs, LR/SC, compressed loads and
  // stores): each sends exactly one access that leaves the group.
  static function int unsigned spike_accesses(dl_core_scoreboard sb);
    int unsigned cnt;
    cnt = 0;
    foreach (sb.expected[i]) begin
      logic [31:0] w;
      if (sb.expected[i].trap) continue;
      w = sb.expected[i].insn;
      if (w[1:0] == 2'b11) begin
        if (w[6:0] == 7'h03 || w[6:0] == 7'h23 || w[6:0] == 7'h2f) cnt++;
      end else if ((w[1:0] == 2'b00 || w[1:0] == 2'b10) &&
                   (w[15:13] == 3'b010 || w[15:13] == 3'b110)) begin
        cnt++;
      end
    end
    return cnt;
  endfunction

  function bit group_active(int unsigned k);
    return (k < num_pairs && pair_on[k]) || (k < num_triples && triple_on[k]);
  endfunction

  // Core c is an outvoted triple member that the recovery unit holds alone in this cycle (its
  // model, rapid recovery document, Outvoted member).
  function bit held_alone(int unsigned c);
    logic [2:0] alone;
    if (!in_triple(c)) return 1'b0;
    alone = rmodel.member_hold_now(main_of[c]);
    return alone[c / (n / 3)];
  endfunction

  // One cycle of the recovery controller model of group slot k (top_recovery_track), from
  // this cycle's compare of its members; its fault events join the boundary model's (their
  // log stamps within a few cycles: the document does not fix the cycle of each).
  localparam int unsigned RecEventSlack = 8;

  function void step_recovery(int unsigned k, longint cyc);
    bit          is_triple;
    int unsigned m0;
    is_triple = k < num_triples && triple_on[k];
    m0        = is_triple ? triple_member(k, 0) : pair_member(k, 0);
    void'(rtrack[k].step(cyc, inj, n, is_triple ? 2 : 1, m0,
                         is_triple ? triple_mask(k) : pair_mask(k), cyc_mismatch[k],
                         cyc_nomaj[k], cyc_flags[k], resync_defer[k], env.mon[m0],
                         acc_pending[m0] != 0));
    while (rtrack[k].model_events.size() > 0) begin
      logic [3:0] code;
      code = 4'(rtrack[k].model_events.pop_front());
      add_event(code, m0, k, 1'b0, cyc);
      events[$].slack = RecEventSlack;
    end
  endfunction

  // An upset of group k in cycle cyc: until the recovery that undoes it, the members' commits
  // are compared tentatively and not with each other.
  function void mark_upset(int unsigned k, bit is_triple, longint cyc);
    logic [7:0] m;
    m = is_triple ? triple_mask(k) : pair_mask(k);
    for (int unsigned c = 0; c < n; c++) begin
      if (!m[c]) continue;
      if (free_from[c] < 0) free_from[c] = cyc;
      env.mon[c].begin_tentative();
    end
  endfunction

  // No recovery followed the upset of group k: every commit since counts.
  function void end_upset(int unsigned k, bit is_triple);
    logic [7:0] m;
    m = is_triple ? triple_mask(k) : pair_mask(k);
    for (int unsigned c = 0; c < n; c++) begin
      if (!m[c]) continue;
      free_from[c] = -1;
      env.mon[c].end_tentative();
    end
  endfunction

  // The group left its recovery: not held any more, every member's monitor back at the
  // rollback record, members whose trace was free (an upset register file) compared again.
  function void on_release(int unsigned k);
    bit is_triple;
    is_triple = k < num_triples && triple_on[k];
    if (is_triple) begin
      held_t[k]   = 1'b0;
      outvoted[k] = 3'b000;
    end else begin
      held[k] = 1'b0;
    end
    // the monitors first: the log's count takes their memory commits outside Spike's trace up
    // to the rollback point only
    for (int unsigned c = 0; c < n; c++) begin
      if (!rtrack[k].members[c]) continue;
      env.mon[c].rollback(rtrack[k].rollback_idx, rtrack[k].rollback_cycle);
      free_from[c] = -1;
      ends[c]      = 1'b1;
    end
    rtrack[k].set_log(acc_left[rtrack[k].main_core], env.mon[rtrack[k].main_core]);
    after_release(k);
  endfunction

  // A test's own checks at the release of group k's recovery.
  virtual function void after_release(int unsigned k);
  endfunction

  function void check_triple(int unsigned k, longint cyc);
    out_bits_t             o[3];
    out_bits_t             maj;
    logic            [2:0] flags;
    logic            [2:0] fresh;
    bit                    two_differ;
    bit                    block_all;
    bit                    rec_kill;
    bit                    rec_hold;
    int unsigned           s;
    dl_hmr_pkg::core_out_t want;
    dl_hmr_pkg::core_out_t got;
    s = triple_member(k, 0);
    got = inj.slot_out[s];
    for (int unsigned m = 0; m < 3; m++) o[m] = out_bits_t'(inj.core_out[triple_member(k, m)]);
    maj = (o[0] & o[1]) | (o[0] & o[2]) | (o[1] & o[2]);
    for (int unsigned m = 0; m < 3; m++) flags[m] = o[m] !== maj;
    fresh = flags & ~outvoted[k];
    // no majority to trust: two members differ now, or a new one after an outvoted one
    two_differ = ($countones(flags) > 1) || ((fresh != 3'b000) && (outvoted[k] != 3'b000));
    // the recovery unit's hold (its model, this cycle)
    rec_hold  = rmodel.hold_now(k);
    block_all = two_differ || held_t[k] || rec_hold;
    want = dl_hmr_pkg::core_out_t'(maj);
    if (block_all) begin
      want.fetch_req_valid   = 1'b0;
      want.fetch_kill        = 1'b0;
      want.icache_flush      = 1'b0;
      want.dbg_reg_req_ready = 1'b0;
      want.dbg_reg_rsp_valid = 1'b0;
    end
    // the recovery's clear cycle forces the main slot's fetch kill (redundancy unit, Hold and
    // clear), also the clear of a software reload
    rec_kill = (rtrack[k].active || rtrack[k].sw_wait) && inj.core_clear[s] === 1'b1;
    if (rec_kill) begin
      // the kill reaches the main slot's L0 (dl_hmr's slot side or after it)
      want.fetch_kill = got.fetch_kill;
      if (inj.l0_kill[s] !== 1'b1) begin
        grpt.error($sformatf("cycle %0d: group %0d: no fetch kill at the L0 in the clear cycle",
                             cyc, k));
      end
    end
    // the voted data request valid is gated by the held state only (the flags are late)
    if (held_t[k] || rec_hold) want.data_req_valid = 1'b0;
    want.data_cancel = want.data_req_valid && (want.data_cancel || block_all);
    compare_slot(s, got, want, $sformatf("triple %0d main", k), cyc);
    if (block_all) begin
      if (got.fetch_req_valid || (got.fetch_kill && !rec_kill) || got.icache_flush) begin
        grpt.error($sformatf("cycle %0d: triple %0d fetch request, kill or flush left", cyc, k));
      end
      if (got.data_req_valid && !got.data_cancel) begin
        grpt.error($sformatf("cycle %0d: triple %0d data request left uncancelled", cyc, k));
      end
      if (inj.spm_req_valid[s] && inj.spm_gnt[s] && !inj.spm_cancel[s]) begin
        grpt.error($sformatf("cycle %0d: triple %0d scratchpad grant not cancelled", cyc, k));
      end
    end
    // the members' hold is compared with the recovery controller model (step_recovery)
    cyc_mismatch[k] = flags != 3'b000;
    cyc_nomaj[k]    = two_differ;
    cyc_flags[k]    = flags;
    if (held_t[k] || rec_hold) begin
      if (inj.spm_req_valid[s]) begin
        grpt.error($sformatf("cycle %0d: held triple %0d requests the scratchpad", cyc, k));
      end
      if ((inj.reg_req_valid[s] && !prev_reg_valid[s]) ||
          (inj.fab_req_valid[s] && !prev_fab_valid[s])) begin
        grpt.error($sformatf("cycle %0d: held triple %0d sends a register-bus or fabric access",
                             cyc, k));
      end
      for (int unsigned m = 0; m < 3; m++) begin
        int unsigned c;
        c = triple_member(k, m);
        if (top_vifs::trace[c].trace[0].valid === 1'b1 ||
            top_vifs::trace[c].trace[1].valid === 1'b1) begin
          grpt.error($sformatf("cycle %0d: core %0d of held triple %0d commits", cyc, c, k));
        end
      end
    end
    if (flags != 3'b000) mismatch_cycles++;
    // the members of a held triple differ until they are restored, and during a recovery
    // sequence the recovery unit decides what a difference means: no new flag is an event
    if (held_t[k] || rtrack[k].active) fresh = 3'b000;
    if (fresh != 3'b000) begin
      int unsigned first;
      first = 0;
      for (int m = 2; m >= 0; m--) if (fresh[m]) first = m;
      add_event(CodeTriple, triple_member(k, first), k, two_differ, cyc);
      events[$].members = flags;
    end
    if (!held_t[k] && !rtrack[k].active) outvoted[k] |= flags;
    // the redundancy unit's own held state: two members differ outside a sequence
    if (two_differ && !held_t[k] && !rtrack[k].active) begin
      held_t[k]      = 1'b1;
      held_t_from[k] = cyc + 1;
    end
  endfunction

  function void check_pair(int unsigned k, longint cyc);
    dl_hmr_pkg::core_out_t a;
    dl_hmr_pkg::core_out_t b;
    dl_hmr_pkg::core_out_t want;
    dl_hmr_pkg::core_out_t got;
    bit                    full;
    bit                    block_all;
    bit                    block_req;
    bit                    rec_kill;
    int unsigned           s;
    s    = pair_member(k, 0);
    a    = inj.core_out[pair_member(k, 0)];
    b    = inj.core_out[pair_member(k, 1)];
    got  = inj.slot_out[s];
    full = a !== b;
    if (full) mismatch_cycles++;
    // A request whose copies differ leaves and is cancelled by the full check in its grant
    // cycle; the slot's valid is the AND of the copies' valids (redundancy unit document, Mode
    // decode); a held pair presents none.
    block_all = full || held[k] || rmodel.hold_now(k);
    block_req = held[k] || rmodel.hold_now(k);
    want = a;
    want.data_req_valid = a.data_req_valid && b.data_req_valid;
    if (block_all) begin
      want.fetch_req_valid   = 1'b0;
      want.fetch_kill        = 1'b0;
      want.icache_flush      = 1'b0;
      want.dbg_reg_req_ready = 1'b0;
      want.dbg_reg_rsp_valid = 1'b0;
    end
    rec_kill = rtrack[k].active && inj.core_clear[s] === 1'b1;
    if (rec_kill) begin
      // the kill reaches the main slot's L0 (dl_hmr's slot side or after it)
      want.fetch_kill = got.fetch_kill;
      if (inj.l0_kill[s] !== 1'b1) begin
        grpt.error($sformatf("cycle %0d: group %0d: no fetch kill at the L0 in the clear cycle",
                             cyc, k));
      end
    end
    if (block_req) want.data_req_valid = 1'b0;
    want.data_cancel = a.data_cancel || block_all;
    compare_slot(s, got, want, $sformatf("pair %0d main", k), cyc);
    // Nothing leaves: the L0 and data router inputs of the main slot, then what the data
    // router passes on (scratchpad grant cancelled, no register-bus or fabric request).
    if (block_all) begin
      if (got.fetch_req_valid || (got.fetch_kill && !rec_kill) || got.icache_flush) begin
        grpt.error($sformatf("cycle %0d: pair %0d fetch request, kill or flush left", cyc, k));
      end
      if (got.data_req_valid && !got.data_cancel) begin
        grpt.error($sformatf("cycle %0d: pair %0d data request left uncancelled", cyc, k));
      end
      if (inj.spm_req_valid[s] && inj.spm_gnt[s] && !inj.spm_cancel[s]) begin
        grpt.error($sformatf("cycle %0d: pair %0d scratchpad grant not cancelled", cyc, k));
      end
    end
    if (block_req && got.data_req_valid) begin
      grpt.error($sformatf("cycle %0d: held pair %0d presents a data request", cyc, k));
    end
    // the members' hold is compared with the recovery controller model (step_recovery)
    cyc_mismatch[k] = full;
    if (held[k] || rmodel.hold_now(k)) begin
      if (inj.spm_req_valid[s]) begin
        grpt.error($sformatf("cycle %0d: held pair %0d requests the scratchpad", cyc, k));
      end
      // the data router sends a register-bus or fabric access one cycle after accepting it:
      // a new one from the mismatch cycle on would be an access that was cancelled or held
      if ((inj.reg_req_valid[s] && !prev_reg_valid[s]) ||
          (inj.fab_req_valid[s] && !prev_fab_valid[s])) begin
        grpt.error($sformatf("cycle %0d: held pair %0d sends a register-bus or fabric access",
                             cyc, k));
      end
      for (int unsigned m = 0; m < 2; m++) begin
        int unsigned c;
        c = pair_member(k, m);
        if (top_vifs::trace[c].trace[0].valid === 1'b1 ||
            top_vifs::trace[c].trace[1].valid === 1'b1) begin
          grpt.error($sformatf("cycle %0d: core %0d of held pair %0d commits", cyc, c, k));
        end
      end
    end
    if (full && !held[k]) begin
      ev_slot_valid[k]  = got.data_req_valid;
      ev_slot_cancel[k] = got.data_cancel;
      ev_spm_valid[k]   = inj.spm_req_valid[s];
      add_event(CodeDual, pair_member(k, 0), k, 1'b0, cyc);
      held[k]      = 1'b1;
      held_from[k] = cyc + 1;
    end
  endfunction

  // The cluster's fault outputs and host interrupt (top-level document, Fault outputs and host
  // interrupt): for a fault event in cycle t, fault_valid_o and fault_code_o of its group slot
  // from t + 1 until software clears them, irq_host_o (both enables set) from t + 4. Not
  // compared while the test clears them (the clear's own latency).
  localparam int unsigned FaultLatency = 1;
  localparam int unsigned IrqLatency = 4;

  function void check_fault_outputs(longint cyc);
    if (outputs_settling) return;
    for (int unsigned g = 0; g < n / 2; g++) begin
      logic v;
      logic [3:0] code;
      v    = env.ctrl.fault_valid[g];
      code = 4'(env.ctrl.fault_code[g]);
      if (fault_first[g] < 0 || fault_clear[g] || cyc < fault_first[g] + FaultLatency) begin
        if (v !== 1'b0) begin
          grpt.error($sformatf("cycle %0d: fault_valid_o[%0d] without a fault event", cyc, g));
        end
      end else if (v !== 1'b1 || code !== fault_code1[g]) begin
        grpt.error($sformatf("cycle %0d: fault_valid_o[%0d] %b code %0d, expected 1 code %0d",
                             cyc, g, v, code, fault_code1[g]));
      end
    end
    if (irq_since < 0 || cyc < irq_since + IrqLatency) begin
      if (env.ctrl.irq_host !== 1'b0) begin
        grpt.error($sformatf("cycle %0d: irq_host_o high, expected low (fault event at %0d)",
                             cyc, irq_since));
      end
    end else if (env.ctrl.irq_host !== 1'b1) begin
      grpt.error($sformatf("cycle %0d: irq_host_o low, expected high since cycle %0d", cyc,
                           irq_since + IrqLatency));
    end
  endfunction

  task model_run();
    forever begin
      @(posedge inj.clk_core_i);
      #0.3;
      if (!model_on || env.in_reset || (env.ctrl.rst_n !== 1'b1)) continue;
      check_cycle(env.ctrl.cycle);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------------------------

  task wait_retired(int unsigned core, int unsigned count);
    while (env.mon[core].retired < count && !env.mon[core].done) begin
      @(posedge env.ctrl.clk_core_i);
    end
  endtask

  // Forces core's output bundle to its value XOR mask for one cycle (with a data request
  // presented when need_data, a fetch request when need_fetch); returns the cycle.
  task upset_bundle(int unsigned core, dl_hmr_pkg::core_out_t mask, bit need_data,
                    output longint cyc, input bit need_fetch = 1'b0);
    longint waited;
    inj.force_done      = 1'b0;
    inj.force_mask      = mask;
    inj.force_need_data = need_data;
    inj.force_need_fetch = need_fetch;
    inj.force_req[core] = 1'b1;
    waited = 0;
    while (!inj.force_done && waited < 5000) begin
      @(posedge env.ctrl.clk_core_i);
      waited++;
    end
    grpt.check(inj.force_done, $sformatf("bundle upset of core %0d never applied", core));
    inj.force_req[core] = 1'b0;
    cyc = inj.force_cycle;
    $display("[cycle %0d] bundle upset of core %0d", cyc, core);
  endtask

  // A one-cycle output upset of core c: one bit of the backup report's next PC (the request
  // fields agree, nothing but the compare sees it).
  task upset_next_pc(int unsigned c, output longint cyc);
    dl_hmr_pkg::core_out_t mask;
    mask = '0;
    mask.backup.next_pc[$urandom_range(31, 1)] = 1'b1;
    upset_bundle(c, mask, 1'b0, cyc);
  endtask

  // A backup-word upset of group slot k: bits (one or two) of a random word of its set among
  // the PC and machine-state words (32 .. 81: valid once a report was taken). Made in the
  // drain of a sequence, while the set is frozen, two cycles after the trigger, so that the
  // check (beat b reads words 16b .. 16b + 15 in the b-th cycle of the drain) reads it.
  task upset_backup(int unsigned k, int unsigned bits);
    int unsigned w;
    int unsigned b0;
    int unsigned b1;
    w = $urandom_range(81, 32);
    b0 = $urandom_range(38, 0);
    b1 = (b0 + $urandom_range(38, 1)) % 39;
    inj.bk_done = 1'b0;
    inj.bk_word = w;
    inj.bk_mask = (64'(1) << b0) | ((bits > 1) ? (64'(1) << b1) : 64'(0));
    inj.bk_req[k] = 1'b1;
    repeat (4) begin
      if (!inj.bk_done) @(posedge env.ctrl.clk_core_i);
    end
    inj.bk_req[k] = 1'b0;
    if (!inj.bk_done) begin
      grpt.error($sformatf("backup upset of group %0d not served by the test bench", k));
      return;
    end
    if (bits > 1) rtrack[k].upset_uncorr++;
    else rtrack[k].upset_corr++;
    $display("[cycle %0d] backup upset of group %0d: word %0d mask %h", inj.bk_cycle, k, w,
             inj.bk_mask);
  endtask

  // Inverts bit bit_idx of register reg_idx in core's register file; returns the cycle.
  task upset_regfile(int unsigned core, int unsigned reg_idx, int unsigned bit_idx,
                     output longint cyc);
    inj.rf_done      = 1'b0;
    inj.rf_reg       = reg_idx;
    inj.rf_bit       = bit_idx;
    inj.rf_req[core] = 1'b1;
    while (!inj.rf_done) @(posedge env.ctrl.clk_core_i);
    cyc = inj.rf_cycle;
    $display("[cycle %0d] register-file upset of core %0d: x%0d bit %0d", cyc, core, reg_idx,
             bit_idx);
  endtask

  // ---------------------------------------------------------------------------------------------
  // End of the run
  // ---------------------------------------------------------------------------------------------

  task wait_ends();
    bit all_done;
    all_done = 1'b0;
    while (!all_done) begin
      @(posedge env.ctrl.clk_core_i);
      all_done = 1'b1;
      for (int unsigned c = 0; c < n; c++) if (ends[c]) all_done &= env.mon[c].done;
    end
  endtask

  // The fault log against the model's events, oldest first: code, core, group, MULTI, VALID,
  // stamps that advance as the events' cycles do; each entry removed with FAULT_POP.
  task check_log(fault_rec_t want[$]);
    logic [31:0] head;
    logic [31:0] stamp;
    logic [31:0] first_stamp;
    logic [31:0] status;
    hmr_read(HmrFaultStatus, status);
    grpt.check(status[0] === (want.size() > 0) && status[12:8] === 5'(want.size()),
               $sformatf("FAULT_STATUS %h, expected NOT_EMPTY %0d COUNT %0d", status,
                         want.size() > 0, want.size()));
    foreach (want[i]) begin
      hmr_read(HmrFaultHead, head);
      hmr_read(HmrFaultStamp, stamp);
      if (check_members && want[i].code == CodeTriple) begin
        grpt.check(head[27:25] === want[i].members, $sformatf(
                   "log entry %0d: FAULT_HEAD %h, MEMBERS %b expected", i, head, want[i].members));
      end
      grpt.check(head[31] === 1'b1 && head[3:0] === want[i].code
                 && head[10:8] === 3'(want[i].core) && head[18:16] === 3'(want[i].group)
                 && head[24] === want[i].multi,
                 $sformatf({"log entry %0d: FAULT_HEAD %h, expected VALID code %0d core %0d ",
                            "group %0d multi %0d"}, i, head, want[i].code, want[i].core,
                           want[i].group, want[i].multi));
      if (i == 0) begin
        first_stamp = stamp;
      end else begin
        grpt.check((stamp - first_stamp) >= 32'(want[i].cycle - want[0].cycle)
                   && (stamp - first_stamp) <= 32'(want[i].cycle - want[0].cycle + want[i].slack),
                   $sformatf("log entry %0d: stamp %0d cycles after the first, events %0d (+%0d)",
                             i, stamp - first_stamp, want[i].cycle - want[0].cycle,
                             want[i].slack));
      end
      // reading never pops
      hmr_expect($sformatf("FAULT_HEAD %0d read again", i), HmrFaultHead, head);
      hmr_write(HmrFaultPop, 32'h1);
    end
    hmr_expect("FAULT_STATUS after the pops", HmrFaultStatus, 32'h0);
    hmr_expect("FAULT_HEAD after the pops", HmrFaultHead, 32'h0, 32'h8000_0000);
  endtask

  // FAULT_OUT / FAULT_CODE from the model's first fault per group slot.
  task check_fault_regs();
    logic [31:0] out;
    logic [31:0] code;
    out  = '0;
    code = '0;
    for (int unsigned g = 0; g < n / 2; g++) begin
      if (fault_first[g] >= 0 && !fault_clear[g]) begin
        out[g]         = 1'b1;
        code[4*g+:4] = fault_code1[g];
      end
    end
    hmr_expect("FAULT_OUT", HmrFaultOut, out);
    hmr_expect("FAULT_CODE", HmrFaultCode, code);
  endtask

  // Clears every fault output (FAULT_OUT), the unit's log (through check_log beforehand) and
  // cluster control's interrupt status; the host interrupt must then fall.
  task clear_faults();
    outputs_settling = 1'b1;
    hmr_write(HmrFaultOut, 32'((64'(1) << (n / 2)) - 1));
    for (int unsigned g = 0; g < n / 2; g++) fault_clear[g] = fault_first[g] >= 0;
    ctrl_write(CtrlIrqStatus, 32'hffff_ffff);
    irq_since = -1;
    repeat (IrqLatency + 2) @(posedge env.ctrl.clk_core_i);
    outputs_settling = 1'b0;
    grpt.check(env.ctrl.fault_valid === '0, $sformatf("fault_valid_o %b after FAULT_OUT clear",
                                                      env.ctrl.fault_valid));
    grpt.check(env.ctrl.irq_host === 1'b0, "irq_host_o still high after the clears");
    hmr_expect("FAULT_OUT after the clear", HmrFaultOut, 32'h0);
  endtask

  // Reads one program's scratchpad region (512 bytes) and compares each byte with ref.
  task check_region(int unsigned p, top_mem_ref ref_mem, int unsigned min_bytes);
    logic [63:0] data[$];
    logic [ 1:0] resp[$];
    bit          aborted;
    logic [31:0] base;
    int unsigned compared;
    base     = cfg.spm_own(p);
    compared = 0;
    env.host.read_burst(cfg.slv_spm(base), 3, 63, data, resp, aborted);
    grpt.check(!aborted && (data.size() == 64),
               $sformatf("scratchpad region of program %0d: %0d beats read", p, data.size()));
    foreach (data[i]) begin
      grpt.check(resp[i] === 2'b00, $sformatf("scratchpad read beat %0d: response %0d", i,
                                              resp[i]));
      for (int b = 0; b < 8; b++) begin
        logic [31:0] a;
        a = base + 32'(8 * i + b);
        if (ref_mem.spm.exists(a)) begin
          compared++;
          grpt.check(data[i][8*b+:8] === ref_mem.spm[a],
                     $sformatf("scratchpad byte %h: %h, expected %h", a, data[i][8*b+:8],
                               ref_mem.spm[a]));
        end
      end
    end
    grpt.check(compared >= min_bytes, $sformatf("program %0d: only %0d scratchpad bytes compared",
                                                p, compared));
  endtask

  // End checks of every core expected to end, of the memory each program left, of the shared
  // word, the unit's registers and log; then the verdict.
  task end_run();
    top_mem_ref  done_mem;
    logic [31:0] total;
    logic [31:0] value;
    logic [ 1:0] resp;
    // let the last uncached accesses and the slave port settle
    repeat (100) @(posedge env.ctrl.clk_core_i);
    done_mem = new(cfg.spm_shared());
    total    = '0;
    for (int unsigned c = 0; c < n; c++) begin
      if (!ends[c]) continue;
      grpt.check(env.mon[c].exit_value == 32'h1,
                 $sformatf("core%0d exit value %h, expected 1 (pass)", c, env.mon[c].exit_value));
      env.mon[c].sb.final_check();
      $display("core%0d (program %0d): %0d commits matched Spike, %0d retired, exit at cycle %0d",
               c, main_of[c], env.mon[c].sb.index, env.mon[c].retired, env.mon[c].done_cycle);
    end
    for (int unsigned p = 0; p < n; p++) begin
      if (main_of[p] != p) continue;  // a helper's own program did not run
      if (ends[p]) begin
        done_mem.add_trace(env.mon[p].sb.expected);
        total += 32'(cfg.amo_n * (p + 1));
      end else begin
        // a held program: the shared increments it committed
        total += 32'(env.mon[p].masked * (p + 1));
      end
    end
    for (int unsigned p = 0; p < n; p++) begin
      if (main_of[p] == p && ends[p]) check_region(p, done_mem, 300);
    end
    // every memory instruction of a program that ran sent one access out of its slot, once
    // (an access answered from the replay log after a rollback does not leave again)
    for (int unsigned p = 0; p < n; p++) begin
      int unsigned want;
      if (main_of[p] != p || !ends[p]) continue;
      // with the accesses of commits outside Spike's trace (a test's retry routine)
      want = spike_accesses(env.mon[p].sb) + env.mon[p].skipped_mem;
      grpt.check(acc_left[p] == longint'(want),
                 $sformatf("slot %0d: %0d data accesses left the slot, Spike's run has %0d", p,
                           acc_left[p], want));
    end
    env.host.read32(cfg.slv_spm(cfg.spm_shared()), value, resp);
    grpt.check(resp === 2'b00 && value === total,
               $sformatf("shared AMO word %h (response %0d), expected %h", value, resp, total));
    foreach (done_mem.fab[a]) begin
      byte unsigned got;
      got = env.mem.image.read_byte(64'(a));
      grpt.check(got === done_mem.fab[a], $sformatf("fabric byte %h: %h, expected %h", a, got,
                                                     done_mem.fab[a]));
    end
    model_on = 1'b0;
    check_mode_regs("at the end");
    check_fault_regs();
    $display("model: %0d cycles checked, %0d with differing bundles, %0d events, %0d gated",
             cycles_checked, mismatch_cycles, events.size(), gated_cycles);
    grpt.check(cycles_checked > 1000, $sformatf("only %0d cycles checked", cycles_checked));
  endtask

  // Ends the simulation with the verdict (the base run's own end checks are not for groups).
  task finish();
    env.close();
    grpt.summary();
    dl_common_tb_pkg::dl_tb_report::finish_all();
  endtask
  // The simulator's processor time so far, for tests that report their own cost.
  function void print_cpu(string what);
    $fflush();
    void'($system({"echo \"", what, ": processor time $(ps -o times= -p $PPID) s\""}));
  endfunction
endclass
