// dl_apb_monitor: records every completed APB transfer as the completer saw it (from the
// registered copies of the interface at each falling edge): address, direction, data, PSLVERR
// and wait states, independent of the driver. The agent compares each record with the driver's
// transfer; a test may read the log (seen) or count transfers.
class dl_apb_monitor;
  virtual dl_apb_if vif;
  dl_apb_txn        seen        [$];
  int unsigned      transfers;
  int unsigned      errors_seen;
  int unsigned      waits;
  int unsigned      max_keep;

  function new(virtual dl_apb_if vif);
    this.vif    = vif;
    transfers   = 0;
    errors_seen = 0;
    waits       = 0;
    max_keep    = 256;
  endfunction

  // One falling edge: a transfer completes where PSEL, PENABLE and PREADY were all high.
  function dl_apb_txn sample ();
    dl_apb_txn t;
    if (vif.s_psel && vif.s_penable && !vif.s_pready) waits++;
    if (!(vif.s_psel && vif.s_penable && vif.s_pready)) return null;
    t             = new();
    t.addr        = vif.s_paddr;
    t.write       = vif.s_pwrite;
    t.wdata       = vif.s_pwdata;
    t.strb        = vif.s_pstrb;
    t.prot        = vif.s_pprot;
    t.rdata       = vif.s_prdata;
    t.slverr      = vif.s_pslverr;
    t.wait_states = waits;
    t.done        = 1'b1;
    waits         = 0;
    transfers++;
    if (t.slverr) errors_seen++;
    seen.push_back(t);
    if (seen.size() > max_keep) void'(seen.pop_front());
    return t;
  endfunction

  function void reset();
    waits = 0;
  endfunction
endclass
