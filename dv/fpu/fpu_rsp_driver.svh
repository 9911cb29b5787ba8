// fpu_rsp_driver: drives rsp_ready_i, independently of rsp_valid_o: runs of ready and of
// backpressure, each run 1 to 6 cycles; a new run is backpressure with probability bp_pct.
class fpu_rsp_driver;
  virtual fpu_if vif;
  fpu_cfg        cfg;
  int unsigned   run_left = 0;
  bit            ready = 1;
  int unsigned   stall_cycles = 0;

  function new(virtual fpu_if vif, fpu_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
  endfunction

  function void drive();
    if (run_left == 0) begin
      ready = !((cfg.bp_pct != 0) && ($urandom_range(0, 99) < cfg.bp_pct));
      run_left = $urandom_range(1, 6);
    end
    run_left--;
    vif.rsp_ready = ready;
    if (!ready) stall_cycles++;
  endfunction
endclass
