// dl_apb_cfg: settings of the APB agent: the chance (percent) and maximum length of the idle gap
// before each transfer, the number of clock cycles after which a transfer without PREADY is an
// error, and the agent's name in reports.
class dl_apb_cfg;
  string       name;
  int unsigned idle_pct;
  int unsigned idle_max;
  int unsigned timeout;

  function new(string name = "apb");
    this.name = name;
    idle_pct  = 50;
    idle_max  = 6;
    timeout   = 4000;
  endfunction
endclass
