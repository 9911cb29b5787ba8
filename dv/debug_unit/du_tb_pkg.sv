// du_tb_pkg: the classes of the debug module's unit bench (tb_debug_unit).
package du_tb_pkg;
  // the bench memory's content before any write: a fixed function of the address
  function automatic logic [7:0] du_init_byte(logic [31:0] addr);
    return 8'((addr * 32'h9e37_79b1) >> 24);
  endfunction

  `include "dl_debug_model.svh"
  `include "du_harts.svh"
  `include "du_bus.svh"
  `include "du_view.svh"
  `include "du_debugger.svh"
  `include "du_test.svh"
endpackage
