// fe_backend: the back end as the front end sees it, and the scoreboard.
// Consumer: takes 0, 1 or 2 instructions a cycle at random. Every delivered instruction is
// checked against the image at its own address (raw bits, length, RVC expansion, fetch_err)
// and against the path the front end itself predicted (it follows the previous instruction's
// prediction, or the last redirect). While on the architectural path, each instruction must be
// the one at the expected PC (no duplicate, no skip); the program model gives its outcome.
// A wrong prediction or a trap on a fetch error ends the architectural path: later
// instructions are wrong-path until the redirect, which goes out with the branch's training
// report after a random delay. Branches send training reports in order; random redirects
// (interrupts) and, with branches, wrong training reports (stale BTB entries) are mixed in.
class fe_backend;
  typedef struct {
    bit                      has_update;
    dl_core_pkg::bp_update_t update;
    bit                      redirect;
    logic [31:0]             redirect_pc;
  } event_t;

  virtual fe_if                         vif;
  fe_cfg                                cfg;
  fe_program                            prog;
  dl_common_tb_pkg::dl_tb_report        rpt;

  event_t                               events          [$];
  bit                                   on_path;
  logic                          [31:0] arch_pc;
  logic                          [31:0] track_pc;
  bit                                   redirect_now;
  logic                          [31:0] redirect_pc;
  // statistics
  int unsigned                          delivered;
  int unsigned                          checked;
  int unsigned                          mispredicts;
  int unsigned                          taken_correct;
  int unsigned                          pred_taken_seen;
  int unsigned                          traps;
  int unsigned                          redirects;
  int unsigned                          err_instrs;
  int unsigned                          compressed_seen;
  int unsigned                          straddles;
  int unsigned                          bogus_updates;
  int unsigned                          mispredict_kind [6];
  int unsigned                          hold_redirects;
  int unsigned                          two_offered;
  longint                               last_delivery;

  function new(virtual fe_if vif, fe_cfg cfg, fe_program prog, dl_common_tb_pkg::dl_tb_report rpt);
    this.vif  = vif;
    this.cfg  = cfg;
    this.prog = prog;
    this.rpt  = rpt;
  endfunction

  // After reset or clear: the stream starts at the boot address.
  function void restart(logic [31:0] pc);
    events.delete();
    on_path  = 1'b1;
    arch_pc  = pc;
    track_pc = pc;
  endfunction

  function logic [31:0] random_pc();
    int unsigned r;
    r = $urandom_range(99);
    if (r < cfg.low_addr_pct) begin
      return {1'b0, 30'($urandom), 1'b0};
    end
    if (r < cfg.low_addr_pct + cfg.wrap_addr_pct) begin
      return 32'hFFFF_FFC0 + 32'($urandom_range(31) * 2);
    end
    if (cfg.branches) begin
      return prog.random_target();
    end
    return {1'b1, 30'($urandom), 1'b0};
  endfunction

  // Redirect and training report of this cycle.
  function void drive_events(bit quiet);
    vif.redirect  = '0;
    vif.bp_update = '0;
    redirect_now  = 1'b0;
    if (quiet) begin
      // A redirect while held, as a restore sets the resume address (never with a clear).
      if (vif.hold && !vif.clear && (events.size() == 0) && on_path && ($urandom_range(
          99
        ) < cfg.hold_redirect_pct)) begin
        redirect_pc        = random_pc();
        vif.redirect.valid = 1'b1;
        vif.redirect.pc    = redirect_pc;
        redirect_now       = 1'b1;
        hold_redirects++;
      end
      return;
    end
    if (events.size() > 0) begin
      if ($urandom_range(2) != 0) begin
        event_t e;
        e = events.pop_front();
        if (e.has_update) begin
          vif.bp_update = e.update;
        end
        if (e.redirect) begin
          vif.redirect.valid = 1'b1;
          vif.redirect.pc    = e.redirect_pc;
          redirect_now       = 1'b1;
          redirect_pc        = e.redirect_pc;
        end
      end
    end else if (on_path && ($urandom_range(999_999) < cfg.redirect_ppm)) begin
      redirect_pc        = random_pc();
      vif.redirect.valid = 1'b1;
      vif.redirect.pc    = redirect_pc;
      redirect_now       = 1'b1;
    end else if (cfg.branches && ($urandom_range(999_999) < cfg.bogus_ppm)) begin
      dl_core_pkg::bp_update_t u;
      u             = '0;
      u.valid       = 1'b1;
      u.pc          = prog.random_target();
      u.compressed  = $urandom_range(1);
      u.taken       = 1'b1;
      u.target      = prog.random_target();
      u.is_cond     = $urandom_range(1);
      u.is_call     = !u.is_cond && ($urandom_range(3) == 0);
      u.is_ret      = !u.is_cond && !u.is_call && ($urandom_range(3) == 0);
      u.mispredict  = 1'b0;
      u.ghr         = dl_core_pkg::GhrBits'($urandom);
      vif.bp_update = u;
      bogus_updates++;
    end
  endfunction

  function void drive_issue(bit quiet);
    int unsigned r;
    vif.issue = 2'b00;
    if (vif.instr[0].valid && vif.instr[1].valid) begin
      two_offered++;
    end
    if (quiet || !vif.instr[0].valid) begin
      return;
    end
    r = $urandom_range(99);
    if (r < cfg.issue0_pct) begin
      return;
    end
    if (vif.instr[1].valid && ($urandom_range(99) < cfg.issue2_pct)) begin
      vif.issue = 2'b11;
    end else begin
      vif.issue = 2'b01;
    end
  endfunction

  local function void check_one(dl_core_pkg::fe_instr_t ins, longint cycle);
    fe_program::instr_t          exp;
    fe_program::outcome_t        o;
    logic                 [31:0] pred_next;
    bit                          mispredict;
    exp = prog.instr_at(ins.pc);
    delivered++;
    last_delivery = cycle;
    rpt.check(ins.pc[0] == 1'b0, $sformatf("odd pc %h", ins.pc));
    rpt.check((ins.raw == exp.raw) && (ins.compressed == exp.compressed), $sformatf(
              "pc %h: raw %h compressed %0d, expected %h %0d",
              ins.pc,
              ins.raw,
              ins.compressed,
              exp.raw,
              exp.compressed
              ));
    rpt.check(ins.instr == exp.instr, $sformatf(
              "pc %h: instr %h, expected %h (raw %h)", ins.pc, ins.instr, exp.instr, exp.raw));
    rpt.check(ins.fetch_err == exp.err, $sformatf(
              "pc %h: fetch_err %0d, expected %0d", ins.pc, ins.fetch_err, exp.err));
    // The last halfword's address and whether only its block faults (the core's PMP check of
    // the second half and the fault address use them).
    rpt.check({ins.pc_second, 1'b0} == (exp.compressed ? ins.pc : ins.pc + 32'd2), $sformatf(
              "pc %h: pc_second %h", ins.pc, {ins.pc_second, 1'b0}));
    rpt.check(ins.err_second == (exp.err && !prog.img.halfword_err(ins.pc)), $sformatf(
              "pc %h: err_second %0d", ins.pc, ins.err_second));
    // The front end follows its own prediction.
    rpt.check(ins.pc == track_pc, $sformatf(
              "pc %h delivered, front-end path expects %h", ins.pc, track_pc));
    pred_next = ins.pred_taken ? ins.pred_target : ins.pc + exp.len;
    track_pc  = pred_next;
    if (exp.compressed) compressed_seen++;
    if (!exp.compressed && (ins.pc[2:1] == 2'd3)) straddles++;
    if (exp.err) err_instrs++;
    if (ins.pred_taken) pred_taken_seen++;
    if (!on_path || redirect_now) begin
      return;
    end
    // Architectural path: exactly the next instruction.
    checked++;
    rpt.check(ins.pc == arch_pc, $sformatf("pc %h delivered, program expects %h", ins.pc, arch_pc));
    if (exp.err && (exp.touches_low || ($urandom_range(99) < cfg.trap_err_pct))) begin
      event_t e;
      e             = '{default: '0};
      e.redirect    = 1'b1;
      e.redirect_pc = random_pc();
      events.push_back(e);
      on_path = 1'b0;
      traps++;
      return;
    end
    o          = prog.step(exp);
    arch_pc    = o.next;
    mispredict = (pred_next != o.next) || (ins.pred_taken && (o.kind == fe_program::SiteNone));
    if ((o.kind != fe_program::SiteNone) || mispredict) begin
      event_t e;
      e                   = '{default: '0};
      e.has_update        = 1'b1;
      e.update.valid      = 1'b1;
      e.update.pc         = ins.pc;
      e.update.compressed = exp.compressed;
      e.update.is_cond    = (o.kind == fe_program::SiteCond);
      e.update.is_call    = (o.kind == fe_program::SiteCall) || (o.kind == fe_program::SiteRetCall);
      e.update.is_ret     = (o.kind == fe_program::SiteRet) || (o.kind == fe_program::SiteRetCall);
      e.update.taken      = o.taken;
      e.update.target     = o.taken ? o.target : o.next;
      e.update.mispredict = mispredict;
      e.update.ghr        = ins.ghr;
      e.redirect          = mispredict;
      e.redirect_pc       = o.next;
      events.push_back(e);
    end
    if (mispredict) begin
      mispredicts++;
      mispredict_kind[o.kind]++;
      if ($test$plusargs("debug")) begin
        $display("[%0t] mispredict pc %h kind %0d pred_taken %0d pred %h actual %h stack %0d",
                 $time, ins.pc, o.kind, ins.pred_taken, pred_next, o.next, prog.stack.size());
      end
      on_path = 1'b0;
    end else if (ins.pred_taken) begin
      taken_correct++;
    end
  endfunction

  // Called after all inputs of the cycle are driven.
  function void observe(longint cycle);
    dl_core_pkg::fe_instr_t [1:0] ins;
    ins = vif.instr;
    if (vif.issue[0]) begin
      check_one(ins[0], cycle);
    end
    if (vif.issue[1]) begin
      check_one(ins[1], cycle);
    end
    if (redirect_now) begin
      redirects++;
      on_path  = 1'b1;
      arch_pc  = redirect_pc;
      track_pc = redirect_pc;
    end
  endfunction
endclass
