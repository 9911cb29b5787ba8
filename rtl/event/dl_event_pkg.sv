// dl_event_pkg: definitions of the event unit and interrupt controller.
// Register offsets and fields of pages PageEvent and PageIrqCtrl and of their alias windows, the
// widths of lines, priorities and core indices, and the decoded operations that pass from the
// event page's decode to its execute logic. No logic, no latency.
package dl_event_pkg;

  localparam int unsigned CoreIdxBits = $clog2(dl_pkg::MaxCores);
  localparam int unsigned MaxBarriers = 8;
  localparam int unsigned BarIdxBits = $clog2(MaxBarriers);
  localparam int unsigned NumLines = 64;  // external interrupt lines
  localparam int unsigned LineIdxBits = $clog2(NumLines);
  localparam int unsigned PrioBits = 3;  // eight levels, 0 never interrupts
  localparam int unsigned SwEventLines = 8;  // event lines 0 .. 7
  localparam int unsigned MaxGroupSlots = dl_pkg::MaxCores / 2;

  // ---------------------------------------------------------------------------------------------
  // Page PageEvent (byte offsets inside the page)
  // ---------------------------------------------------------------------------------------------

  localparam logic [11:0] OffEvInfo = 12'h000;
  localparam logic [11:0] OffEvTrigger = 12'h004;
  localparam logic [11:0] OffMtimeLo = 12'h010;
  localparam logic [11:0] OffMtimeHi = 12'h014;
  localparam logic [11:0] OffEvHostMask = 12'h020;
  localparam logic [11:0] OffEvHostBuffer = 12'h024;
  localparam logic [11:0] OffEvHostClear = 12'h028;
  // Barrier b: base + 0x10 b, registers at +0x0 mask, +0x4 arrived, +0x8 wait.
  localparam logic [11:0] OffBarBase = 12'h100;
  localparam int unsigned BarStrideBits = 4;
  localparam logic [3:0] BarRegMask = 4'h0;
  localparam logic [3:0] BarRegArrived = 4'h4;
  localparam logic [3:0] BarRegWait = 4'h8;
  // Core block c: base + 0x20 c; in the alias event window the requester's block is at 0x000.
  localparam logic [11:0] OffCoreBase = 12'h200;
  localparam int unsigned BlockStrideBits = 5;
  localparam logic [4:0] CoreRegEvMask = 5'h00;
  localparam logic [4:0] CoreRegEvBuffer = 5'h04;
  localparam logic [4:0] CoreRegEvClear = 5'h08;
  localparam logic [4:0] CoreRegEvWait = 5'h0C;
  localparam logic [4:0] CoreRegMsip = 5'h10;
  localparam logic [4:0] CoreRegMtimecmpLo = 5'h14;
  localparam logic [4:0] CoreRegMtimecmpHi = 5'h18;

  // EV_TRIGGER fields.
  localparam int unsigned TrigLinesLsb = 0;
  localparam int unsigned TrigCoresLsb = 16;
  localparam int unsigned TrigHostBit = 24;  // the host's event buffer gets the lines too

  // ---------------------------------------------------------------------------------------------
  // Page PageIrqCtrl
  // ---------------------------------------------------------------------------------------------

  localparam logic [11:0] OffIcInfo = 12'h000;
  localparam logic [11:0] OffIcPendingLo = 12'h080;
  localparam logic [11:0] OffIcPendingHi = 12'h084;
  localparam logic [11:0] OffIcClaimedLo = 12'h088;
  localparam logic [11:0] OffIcClaimedHi = 12'h08C;
  localparam logic [11:0] OffIcPrioBase = 12'h100;  // + 4 l
  // Target block t: base + 0x20 t; in the alias interrupt window the requester's block at 0x000.
  localparam logic [11:0] OffIcTargetBase = 12'h200;
  localparam logic [4:0] TgtRegEnableLo = 5'h00;
  localparam logic [4:0] TgtRegEnableHi = 5'h04;
  localparam logic [4:0] TgtRegThreshold = 5'h08;
  localparam logic [4:0] TgtRegClaim = 5'h0C;
  localparam logic [4:0] TgtRegTop = 5'h10;

  // CLAIM and TOP read fields.
  localparam int unsigned ClaimValidBit = 31;
  localparam int unsigned TopPrioLsb = 8;

  // ---------------------------------------------------------------------------------------------
  // Event page: decoded operation of the executing request
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [4:0] {
    EvOpNone,        // no request executes
    EvOpError,       // offset without a register
    EvOpIgnore,      // write to a read-only register, or a read of a write-only one (reads 0)
    EvOpReadInfo,
    EvOpTrigger,     // write EV_TRIGGER
    EvOpMtime,       // read or write MTIME_LO / MTIME_HI
    EvOpBarMask,     // read or write BAR_MASK
    EvOpBarArrived,  // read BAR_ARRIVED
    EvOpBarWait,     // read BAR_WAIT
    EvOpEvMask,      // read or write EV_MASK
    EvOpEvBuffer,    // read EV_BUFFER
    EvOpEvClear,     // write EV_CLEAR
    EvOpEvWait,      // read EV_WAIT
    EvOpMsip,        // read or write MSIP
    EvOpMtimecmp,    // read or write MTIMECMP_LO / MTIMECMP_HI
    EvOpHostMask,    // read or write EV_HOST_MASK
    EvOpHostBuffer,  // read EV_HOST_BUFFER
    EvOpHostClear    // write EV_HOST_CLEAR
  } ev_op_e;

endpackage
