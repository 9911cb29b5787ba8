// top_test_irq_spike: software, timer and external interrupts taken by independent cores under
// the Spike comparison. Every core runs top_irq_spike.S, which raises each interrupt itself
// (its own MSIP, its own MTIMECMP set in the past, its interrupt-controller line enabled in its
// own target) while it cannot be taken, waits for it (wfi) or a fixed delay, and then allows it
// by one instruction, so that the core and Spike (the reference build on Spike's CLINT, PLIC
// and UART) take it before the same instruction; nine interrupts per core. The commit trace is
// compared with Spike's through the interrupt entries, handlers (mcause, mepc) and returns; the
// device routines are left out (tb_unit_begin .. tb_unit_end) and their accesses are compared
// with the event-unit and interrupt-controller models by the unit monitor, every core's
// interrupt inputs cycle by cycle.
// The test bench holds line 8 + c high for core c from before boot to the end (each core claims
// and completes its own line; the line is pending again after each complete, until the core
// enables it in its target again).
// End checks: those of every run (exit codes, every Spike record matched, memory image), every
// core's valid claims seen by the unit monitor equal to its three external interrupts.
class top_test_irq_spike extends top_unit_base;
  localparam int unsigned FirstLine = 8;
  localparam int unsigned ExternalPerCore = 3;

  function new(top_cfg cfg);
    super.new(cfg);
  endfunction

  virtual task body();
    logic [63:0] lines;
    lines = '0;
    for (int unsigned c = 0; c < cfg.num_cores; c++) lines[FirstLine+c] = 1'b1;
    env.irq.set_mask(lines, 1'b1);
    env.irq.wait_settled();
    env.boot();
    env.wait_cores();
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      env.rpt.check(env.unit_mon.claims_valid[c] == ExternalPerCore, $sformatf(
                    "core%0d: %0d valid claims seen, expected %0d", c, env.unit_mon.claims_valid[c],
                    ExternalPerCore));
    end
  endtask
endclass
