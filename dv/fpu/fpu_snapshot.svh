// fpu_snapshot: the value of every port of dl_fpu in one cycle, as the next rising edge takes it.
typedef struct {
  logic        rst_n;
  logic        req_valid;
  dl_fpu_req_t req;
  logic        req_ready;
  logic        rsp_valid;
  dl_fpu_rsp_t rsp;
  logic        rsp_ready;
  logic        flush;
  logic        busy;
} fpu_snapshot_t;

// An operation accepted by the unit, with the reference's result.
typedef struct {
  dl_fpu_req_t req;
  logic [31:0] value;
  logic [4:0]  flags;
  longint      accepted;  // cycle at whose end it was accepted
  longint      offered;   // first cycle its result was offered
  bit          was_offered;
} fpu_entry_t;
