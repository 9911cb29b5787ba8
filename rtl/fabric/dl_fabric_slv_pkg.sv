// dl_fabric_slv_pkg: definitions shared by the parts of the AXI slave port (dl_fabric_slv): the
// burst kind found by the burst decode. No logic, no latency.
package dl_fabric_slv_pkg;

  typedef enum logic [2:0] {
    KindSpm    = 3'd0,   // scratchpad burst: word accesses on the two lanes
    KindReg    = 3'd1,   // register burst: register accesses, one word at a time
    KindDecErr = 3'd2,   // hole: DECERR, no access
    KindSlvErr = 3'd3,   // FIXED, WRAP, oversized or 4 KiB-crossing burst: SLVERR, no access
    KindPush   = 3'd4    // write of the work-queue push page: one push per full beat
  } slv_kind_e;

endpackage
