// ev_tb_pkg: the classes of the event unit's register bench (tb_event_unit).
package ev_tb_pkg;
  `include "ev_model.svh"
  `include "ev_test.svh"
endpackage
