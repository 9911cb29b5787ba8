// dl_apb_agent_pkg: the class-based APB4 requester agent for the top-level test bench. Create a
// dl_apb_agent on a dl_apb_if with a dl_apb_cfg and fork its run() task; then call access()
// (or read() / write()), which waits for the transfer to complete. The driver leaves random
// idle gaps between transfers (cfg.idle_pct, cfg.idle_max) and may start the next setup phase
// right after PREADY; the monitor records every completed transfer and the checker counts the
// protocol rules in the agent's report. A reset (rst_ni low) aborts the transfer in flight.
package dl_apb_agent_pkg;
  `include "dl_apb_cfg.svh"
  `include "dl_apb_txn.svh"
  `include "dl_apb_driver.svh"
  `include "dl_apb_monitor.svh"
  `include "dl_apb_checker.svh"
  `include "dl_apb_agent.svh"
endpackage
