// dl_debug_pkg: register numbers, command encodings and the internal structs of the debug module
// (debug-module specification; numbers and fields as in the RISC-V External Debug Support 0.13.2).
package dl_debug_pkg;

  // Debug module register numbers (PADDR[8:2]).
  localparam logic [6:0] DmData0 = 7'h04;
  localparam logic [6:0] DmData1 = 7'h05;
  localparam logic [6:0] DmControl = 7'h10;
  localparam logic [6:0] DmStatus = 7'h11;
  localparam logic [6:0] DmHartInfo = 7'h12;
  localparam logic [6:0] DmAbstractCs = 7'h16;
  localparam logic [6:0] DmCommand = 7'h17;
  localparam logic [6:0] DmAbstractAuto = 7'h18;
  localparam logic [6:0] DmSbCs = 7'h38;
  localparam logic [6:0] DmHaltSum0 = 7'h40;

  localparam logic [3:0] DmVersion013 = 4'd2;
  localparam logic [3:0] DataCount = 4'd2;
  localparam int unsigned HartSelBits = 10;  // hartsello

  // abstractcs.cmderr
  typedef enum logic [2:0] {
    CmdErrNone         = 3'd0,
    CmdErrBusy         = 3'd1,
    CmdErrNotSupported = 3'd2,
    CmdErrException    = 3'd3,
    CmdErrHaltResume   = 3'd4,
    CmdErrBus          = 3'd5,
    CmdErrOther        = 3'd7
  } cmderr_e;

  // command.cmdtype
  localparam logic [7:0] CmdAccessRegister = 8'd0;
  localparam logic [7:0] CmdAccessMemory = 8'd2;

  // Register numbers of the access-register command handled by the core's debug port.
  localparam logic [15:0] RegnoCsrLast = 16'h0FFF;
  localparam logic [15:0] RegnoGprFirst = 16'h1000;
  localparam logic [15:0] RegnoGprLast = 16'h101F;

  // One debug module register access, crossed from clk_fabric.
  typedef struct packed {
    logic        write;
    logic [6:0]  addr;
    logic [31:0] wdata;
  } dm_req_t;

  typedef struct packed {logic [31:0] rdata;} dm_rsp_t;

  // One word access of the bus master: byte address, byte enables and the write data in the
  // byte lanes of the addressed word.
  typedef struct packed {
    logic [31:0] addr;
    logic        we;
    logic [3:0]  be;
    logic [31:0] wdata;
  } bus_req_t;

  typedef struct packed {
    logic [31:0] rdata;  // the addressed word
    logic        err;
  } bus_rsp_t;

endpackage
