// dl_dma_pkg: definitions of the DMA unit (dl_dma). Descriptor, row and status types, the
// fixed FIFO depths, the register offsets of page PageDma and the helpers that derive beat
// sizes from the configuration. Field meanings are those of the DMA document.
// No logic, no latency.
package dl_dma_pkg;

  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned DescDepth = 4;  // descriptor FIFO entries per channel
  localparam int unsigned DoneDepth = 8;  // completion FIFO entries (and push credits)
  localparam int unsigned RowBytesBits = 24;
  localparam int unsigned RowsBits = 16;
  localparam int unsigned TagBits = 16;
  localparam int unsigned BurstBeats = 16;  // longest AXI burst
  localparam int unsigned LenBits = 4;  // beats - 1 of a burst
  localparam int unsigned BeatCntBits = 22;  // beats of one row: up to 2^21 + 1 (8-byte beats)
  localparam int unsigned MaxSlots = 8;  // read IDs per channel, at most
  localparam int unsigned SlotBits = 3;  // a read ID (the *_slot signals carry read IDs)
  localparam int unsigned BurstsPerId = 2;  // read bursts outstanding per read ID
  localparam int unsigned BufFreeBits = 8;  // free beats of a reorder buffer: 0 .. 128
  localparam int unsigned RdBeats = 8;  // read beats inside the scratchpad port engine
  localparam int unsigned PortFifoDepth = 4;  // word ops per scratchpad port FIFO
  localparam int unsigned WFifoDepth = 20;  // W beats per channel: a burst and four of the next
  localparam int unsigned AwFifoDepth = 4;
  localparam int unsigned RdRowDepth = 4;  // rows waiting for the read side
  // Sequence numbers of the descriptors in flight on one channel (at most DescDepth + 1: the
  // current one and those loaded behind it, which stay in the descriptor FIFO).
  localparam int unsigned SeqBits = 3;
  localparam logic [3:0] AxCacheDma = 4'b0010;  // normal non-cacheable

  // ---------------------------------------------------------------------------------------------
  // Completion status
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [2:0] {
    StatusNone       = 3'd0,  // empty completion FIFO (never an entry)
    StatusOk         = 3'd1,
    StatusReadError  = 3'd2,
    StatusWriteError = 3'd3,
    StatusAborted    = 3'd4
  } dma_status_e;

  typedef struct packed {
    logic [TagBits-1:0] tag;
    logic               region;  // the error came from a row's address check
    dma_status_e        status;
  } done_entry_t;

  // ---------------------------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0]             src;
    logic [31:0]             dst;
    logic [RowBytesBits-1:0] row_bytes;
    logic [RowsBits-1:0]     rows;
    logic [31:0]             src_stride;
    logic [31:0]             dst_stride;
    logic [TagBits-1:0]      tag;
  } desc_t;

  // Byte offsets inside a beat are sized for the widest beat (16 bytes); narrower beats leave
  // the top bits 0.
  localparam int unsigned OffBits = 4;

  // One row for the read side: beat-aligned source address, its beats, and the sequence number
  // of its descriptor (counted up at every descriptor loaded into the row generator).
  typedef struct packed {
    logic [31:0]            addr;
    logic [BeatCntBits-1:0] beats;
    logic [SeqBits-1:0]     seq;
  } rd_row_t;

  // One row for the realigner: beat-aligned destination address, source and destination beats,
  // lead (source offset at or below the destination offset: every destination beat takes bytes
  // of the source beat with its own index), shift_m1 = (src offset - dst offset - 1) mod B (the
  // byte shift of the {current, held} window, less one), and the byte offsets of the row's first
  // and last destination bytes inside their beats; the descriptor's sequence number, desc_last
  // on the last row of a descriptor whose rows are all legal.
  typedef struct packed {
    logic [SeqBits-1:0]     seq;
    logic                   desc_last;
    logic [31:0]            dst_addr;
    logic [BeatCntBits-1:0] src_beats;
    logic [BeatCntBits-1:0] dst_beats;
    logic [OffBits-1:0]     shift_m1;
    logic                   lead;
    logic [OffBits-1:0]     first_off;
    logic [OffBits-1:0]     last_off;
  } al_row_t;

  // Region kind of one side of a descriptor.
  typedef enum logic {
    KindSpm    = 1'b0,
    KindFabric = 1'b1
  } side_kind_e;

  // ---------------------------------------------------------------------------------------------
  // Channel states
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [2:0] {
    ChIdle     = 3'd0,
    ChRun      = 3'd1,
    ChDrain    = 3'd2,
    ChDone     = 3'd3,
    ChStopped  = 3'd4,
    ChDiscard  = 3'd5,
    ChDoneNext = 3'd6
  } chan_state_e;

  // ---------------------------------------------------------------------------------------------
  // Register map (page PageDma), byte offsets inside the page
  // ---------------------------------------------------------------------------------------------

  localparam logic [11:0] OffInfo = 12'h000;
  localparam logic [11:0] OffSrc = 12'h010;
  localparam logic [11:0] OffDst = 12'h014;
  localparam logic [11:0] OffRowBytes = 12'h018;
  localparam logic [11:0] OffRows = 12'h01C;
  localparam logic [11:0] OffSrcStride = 12'h020;
  localparam logic [11:0] OffDstStride = 12'h024;
  localparam logic [11:0] OffChBase = 12'h100;
  localparam int unsigned ChStrideLog2 = 5;  // 0x20 per channel
  // offsets inside a channel block
  localparam logic [4:0] ChOffCtrl = 5'h00;
  localparam logic [4:0] ChOffPush = 5'h04;
  localparam logic [4:0] ChOffCmd = 5'h08;
  localparam logic [4:0] ChOffStatus = 5'h0C;
  localparam logic [4:0] ChOffDoneHead = 5'h10;
  localparam logic [4:0] ChOffDonePop = 5'h14;

  // CH_CTRL fields
  localparam int unsigned CtrlIrqDoneBit = 8;
  localparam int unsigned CtrlIrqErrBit = 9;
  localparam logic [1:0] CtrlClassReset = 2'd1;
  // CH_CMD bits
  localparam int unsigned CmdAbortBit = 0;
  localparam int unsigned CmdRestartBit = 1;
  localparam int unsigned CmdClearBit = 2;

  // Channel control from the register target.
  typedef struct packed {
    logic [1:0] qos_class;
    logic       irq_done_en;
    logic       irq_err_en;
  } chan_ctrl_t;

  // Channel status toward the register target.
  typedef struct packed {
    logic        active;
    logic        stopped;
    logic        aborting;
    logic        error;
    logic        push_refused;
    logic [3:0]  queued;
    logic [3:0]  done_count;
    logic [3:0]  credits;
    done_entry_t done_head;
  } chan_status_t;

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------

  function automatic int unsigned beat_bytes(dl_pkg::dl_cfg_t cfg);
    return cfg.MstDataBits / 8;
  endfunction

  function automatic int unsigned beat_log2(dl_pkg::dl_cfg_t cfg);
    return (cfg.MstDataBits == 128) ? 4 : 3;
  endfunction

  // Scratchpad byte-address bits (dl_spm: bank, row and byte bits).
  function automatic int unsigned spm_addr_bits(dl_pkg::dl_cfg_t cfg);
    return $clog2(dl_pkg::dl_spm_bytes(cfg));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
