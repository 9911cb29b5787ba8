// top_irq_agent: the interrupt agent on the cluster's 64 level-sensitive lines (irq_i). It keeps
// its own timing: every change is made at a random time inside the clk_core period, never on a
// clk_core edge (the lines are asynchronous to the cluster, which synchronizes them), so that
// the two-flop synchronizers see changes anywhere in the cycle. A test raises and lowers lines
// directly (raise(), lower(): after a random sub-cycle delay), or runs random traffic on a set
// of lines (random assertion and release with random hold and gap times). Every change is
// recorded with its time, and settled() says whether no line has changed for long enough that
// the synchronized levels inside the cluster equal the driven ones (two synchronizer stages and
// the controller's registered gateway, with margin).
// Every delay below is at least 50 ps (sub_cycle_ns), never zero.
// verilator lint_off ZERODLY
class top_irq_agent;
  // core cycles after a change before the cluster's view has settled
  localparam int unsigned SettleCycles = 8;
  localparam real CorePeriodNs = 2.5;

  typedef struct {
    realtime     t;
    longint      cycle;
    int unsigned line;
    bit          level;
  } change_t;

  virtual top_ctrl_if                   ctrl;
  dl_common_tb_pkg::dl_tb_report        rpt;
  logic                          [63:0] level;
  longint                               last_change;
  change_t                              log_q       [$];
  int unsigned                          raises;
  int unsigned                          lowers;
  bit                                   stop;

  function new(virtual top_ctrl_if ctrl);
    this.ctrl   = ctrl;
    rpt         = new("irq_agent");
    level       = '0;
    last_change = 0;
    raises      = 0;
    lowers      = 0;
    stop        = 1'b0;
  endfunction

  // A random delay inside one clk_core period that avoids the edges by at least 50 ps.
  static function real sub_cycle_ns();
    return 0.05 + real'($urandom_range(2399)) / 1000.0;
  endfunction

  function void apply(int unsigned line, bit value);
    change_t c;
    if (level[line] == value) return;
    level[line]    = value;
    ctrl.irq[line] = value;
    last_change    = ctrl.cycle;
    c.t            = $realtime;
    c.cycle        = ctrl.cycle;
    c.line         = line;
    c.level        = value;
    log_q.push_back(c);
    if (value) raises++;
    else lowers++;
  endfunction

  // Drives a line after a random delay inside the current core cycle.
  task set(int unsigned line, bit value);
    #(sub_cycle_ns());
    apply(line, value);
  endtask

  task raise(int unsigned line);
    set(line, 1'b1);
  endtask

  task lower(int unsigned line);
    set(line, 1'b0);
  endtask

  // Drives several lines at once (one change time for all of them).
  task set_mask(logic [63:0] mask, bit value);
    #(sub_cycle_ns());
    for (int unsigned l = 0; l < 64; l++) begin
      if (mask[l]) apply(l, value);
    end
  endtask

  function bit settled();
    return (ctrl.cycle - last_change) >= SettleCycles;
  endfunction

  task wait_settled();
    while (!settled()) @(posedge ctrl.clk_core_i);
  endtask

  // Random traffic on the lines of mask until stop: each step waits a random time (not a
  // multiple of the core period), then flips one random line of the mask.
  task random_traffic(logic [63:0] mask, int unsigned min_ns, int unsigned max_ns);
    int unsigned lines[$];
    for (int unsigned l = 0; l < 64; l++) begin
      if (mask[l]) lines.push_back(l);
    end
    if (lines.size() == 0) return;
    while (!stop) begin
      int unsigned l;
      #(real'($urandom_range(max_ns, min_ns)) + sub_cycle_ns());
      if (stop) break;
      l = lines[$urandom_range(lines.size()-1)];
      apply(l, !level[l]);
    end
  endtask

  // Lowers every line (reset of the agent's state after a test step).
  task release_all();
    set_mask('1, 1'b0);
  endtask

  function string stats();
    return $sformatf("irq_agent: %0d raises, %0d lowers", raises, lowers);
  endfunction
endclass
// verilator lint_on ZERODLY
