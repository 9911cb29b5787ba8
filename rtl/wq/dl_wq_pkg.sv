// dl_wq_pkg: definitions of the work-queue dispatcher (dl_wq): register offsets and fields of
// page PageWq, the pop block layout, the pop result codes, the empty value, and the pop request
// that passes from the register decode to the dispatcher. No logic, no latency.
package dl_wq_pkg;

  localparam int unsigned MaxQueues = 8;  // width of per-queue masks and of queue_idx
  localparam int unsigned QueueIdxBits = 3;
  localparam int unsigned CoreIdxBits = 3;

  // Page-level registers.
  localparam logic [11:0] OffId = 12'h000;
  localparam logic [11:0] OffConfig = 12'h004;
  localparam logic [11:0] OffOverflow = 12'h008;
  localparam logic [11:0] OffIrq = 12'h00C;
  localparam logic [11:0] OffNonEmpty = 12'h010;
  localparam logic [11:0] OffWaiting = 12'h014;
  localparam logic [31:0] IdValue = 32'h444C_5751;  // "DLWQ"

  // Queue blocks: 0x100 + 0x20 * q, word index inside the block.
  localparam logic [11:0] QueueBase = 12'h100;
  localparam int unsigned QueueStrideBits = 5;  // 0x20 bytes per queue
  localparam logic [2:0] QWordCfg = 3'd0;
  localparam logic [2:0] QWordMark = 3'd1;
  localparam logic [2:0] QWordStatus = 3'd2;
  localparam logic [2:0] QWordPushed = 3'd3;
  localparam logic [2:0] QWordPopped = 3'd4;
  localparam logic [2:0] QWordDropped = 3'd5;
  localparam logic [2:0] QWordCtrl = 3'd6;

  // QCFG fields.
  localparam int unsigned CfgEnBit = 0;
  localparam int unsigned CfgClassLsb = 4;
  localparam int unsigned CfgWeightLsb = 8;
  localparam int unsigned CfgAffinityLsb = 16;
  localparam int unsigned CfgHighIeBit = 24;
  localparam int unsigned CfgLowIeBit = 25;
  // QMARK fields.
  localparam int unsigned MarkHighLsb = 0;
  localparam int unsigned MarkLowLsb = 16;
  localparam int unsigned MarkBits = 16;
  // QSTATUS fields.
  localparam int unsigned StatOverflowBit = 16;
  localparam int unsigned StatHighBit = 17;
  localparam int unsigned StatLowBit = 18;
  localparam int unsigned StatFullBit = 19;
  // QCTRL fields.
  localparam int unsigned CtrlFlushBit = 0;
  localparam int unsigned CtrlClearBit = 1;

  // Pop blocks: 0x400 + 0x80 * c on the page; offset 0x000 of the alias sub-window.
  localparam logic [11:0] PopBase = 12'h400;
  localparam int unsigned PopStrideBits = 7;  // 0x80 bytes per core
  localparam logic [6:0] PopOffPop = 7'h00;
  localparam logic [6:0] PopOffTryPop = 7'h04;
  localparam logic [6:0] PopOffHi = 7'h08;
  localparam logic [6:0] PopOffStatus = 7'h0C;
  localparam logic [6:0] PopOffQPop = 7'h20;  // + 4q
  localparam logic [6:0] PopOffQTryPop = 7'h40;  // + 4q

  // POP_STATUS: [2:0] result, [10:8] queue.
  typedef enum logic [2:0] {
    PopNone  = 3'd0,
    PopDesc  = 3'd1,
    PopEmpty = 3'd2,
    PopRetry = 3'd3,
    PopError = 3'd4
  } pop_result_e;

  localparam int unsigned PopStatusQueueLsb = 8;

  // A pop answered without a descriptor returns this low word (RegRetryValue); POP_STATUS tells
  // an empty try-pop, a withdrawn pop and a descriptor whose low word has this value apart.
  localparam logic [31:0] EmptyValue = dl_pkg::RegRetryValue;

  // Pop request from the register decode to the dispatcher (requester is a core).
  typedef struct packed {
    logic [CoreIdxBits-1:0]  core;
    logic                    try_pop;    // answer at once if nothing is eligible
    logic                    directed;   // one queue only
    logic [QueueIdxBits-1:0] dir_queue;  // the directed queue (POP_STATUS of an error)
    logic [MaxQueues-1:0]    mask;       // queues it may take from
  } pop_req_t;

  // Answer of a waiting pop without a descriptor.
  typedef enum logic [1:0] {
    AnsEmpty = 2'd0,
    AnsRetry = 2'd1,
    AnsError = 2'd2
  } answer_e;

endpackage
