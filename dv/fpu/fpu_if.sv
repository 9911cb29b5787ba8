// fpu_if: the ports of dl_fpu for its unit test bench: reset, request and result handshakes,
// flush and busy. The bench drives the inputs after the falling edge and samples everything
// shortly after, so that every value it reads is the one the next rising edge takes.
interface fpu_if (
  input logic clk_i
);
  logic                    rst_n;
  logic                    req_valid;
  dl_fpu_pkg::dl_fpu_req_t req;
  logic                    req_ready;
  logic                    rsp_valid;
  dl_fpu_pkg::dl_fpu_rsp_t rsp;
  logic                    rsp_ready;
  logic                    flush;
  logic                    busy;
endinterface
