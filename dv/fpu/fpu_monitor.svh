// fpu_monitor: samples every port of dl_fpu once per cycle, after the inputs have settled.
class fpu_monitor;
  virtual fpu_if vif;

  function new(virtual fpu_if vif);
    this.vif = vif;
  endfunction

  function fpu_snapshot_t sample();
    fpu_snapshot_t s;
    s.rst_n     = vif.rst_n;
    s.req_valid = vif.req_valid;
    s.req       = vif.req;
    s.req_ready = vif.req_ready;
    s.rsp_valid = vif.rsp_valid;
    s.rsp       = vif.rsp;
    s.rsp_ready = vif.rsp_ready;
    s.flush     = vif.flush;
    s.busy      = vif.busy;
    return s;
  endfunction
endclass
