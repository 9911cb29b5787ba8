// slv_push_model: the work-queue dispatcher behind the slave port's push port. Ready at random
// (push_ready_pct); every accepted push is reported to the scoreboard and answered in the next
// cycle with push_rsp_valid and, at random (push_err_pct), push_rsp_err (the descriptor
// dropped), as the work-queue push port of the unit interfaces specifies. It counts pushes and
// the span of their cycles for the throughput measurement.
class slv_push_model;
  virtual slv_core_if vif;
  slv_cfg             tcfg;
  slv_scoreboard      sb;
  dl_common_tb_pkg::dl_tb_report rpt;
  longint             cycle;
  int unsigned        pushes;
  int unsigned        dropped;
  longint             first_push;
  longint             last_push;
  bit                 p_valid;
  bit                 p_ready;
  dl_pkg::dl_wq_push_t p_push;

  function new(virtual slv_core_if vif, slv_cfg tcfg, slv_scoreboard sb);
    this.vif  = vif;
    this.tcfg = tcfg;
    this.sb   = sb;
    rpt       = new("push");
    cycle     = 0;
    clear_stats();
  endfunction

  function void clear_stats();
    pushes     = 0;
    dropped    = 0;
    first_push = -1;
    last_push  = -1;
  endfunction

  // Pushes per core cycle between the first and the last push since clear_stats().
  function real rate();
    if (pushes < 2) return 0.0;
    return real'(pushes) / real'(last_push - first_push + 1);
  endfunction

  function void idle();
    vif.push_ready     = 1'b0;
    vif.push_rsp_valid = 1'b0;
    vif.push_rsp_err   = 1'b0;
    p_valid            = 1'b0;
  endfunction

  task run();
    bit err;
    idle();
    forever begin
      @(negedge vif.clk_i);
      cycle++;
      if (!vif.rst_n || !vif.s_rst_n) begin
        idle();
        continue;
      end
      // a push offered and not taken keeps its payload (valid/ready)
      if (p_valid && !p_ready) begin
        rpt.check(vif.s_push_valid && (vif.s_push == p_push),
                  "push valid or payload changed before ready");
      end
      p_valid = vif.s_push_valid;
      p_ready = vif.s_push_ready;
      p_push  = vif.s_push;
      vif.push_rsp_valid = 1'b0;
      vif.push_rsp_err   = 1'b0;
      if (vif.s_push_valid && vif.s_push_ready) begin
        err = $urandom_range(99) < tcfg.push_err_pct;
        sb.push_seen(vif.s_push, err);
        vif.push_rsp_valid = 1'b1;
        vif.push_rsp_err   = err;
        pushes++;
        if (err) dropped++;
        if (first_push < 0) first_push = cycle;
        last_push = cycle;
      end
      vif.push_ready = $urandom_range(99) < tcfg.push_ready_pct;
    end
  endtask
endclass
