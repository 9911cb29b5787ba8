// dma_regs: the register map of the DMA page (DMA document, Registers) on a dma_reg_access:
// staging registers per requester, the channel blocks (CH_CTRL, CH_PUSH, CH_CMD, CH_STATUS,
// CH_DONE_HEAD, CH_DONE_POP), and the software sequences the tests use: stage and push a
// descriptor, take the oldest completion entry, abort, restart, clear the flags.
class dma_regs;
  // offsets
  localparam logic [11:0] RegInfo = 12'h000;
  localparam logic [11:0] RegSrc = 12'h010;
  localparam logic [11:0] RegDst = 12'h014;
  localparam logic [11:0] RegRowBytes = 12'h018;
  localparam logic [11:0] RegRows = 12'h01C;
  localparam logic [11:0] RegSrcStride = 12'h020;
  localparam logic [11:0] RegDstStride = 12'h024;
  localparam logic [11:0] RegChBase = 12'h100;
  localparam logic [11:0] RegChStep = 12'h020;
  localparam logic [11:0] ChCtrl = 12'h000;
  localparam logic [11:0] ChPush = 12'h004;
  localparam logic [11:0] ChCmd = 12'h008;
  localparam logic [11:0] ChStatus = 12'h00C;
  localparam logic [11:0] ChDoneHead = 12'h010;
  localparam logic [11:0] ChDonePop = 12'h014;
  // CH_CMD bits
  localparam logic [31:0] CmdAbort = 32'h1;
  localparam logic [31:0] CmdRestart = 32'h2;
  localparam logic [31:0] CmdClearFlags = 32'h4;
  // sizes
  localparam int unsigned DescDepth = 4;
  localparam int unsigned DoneDepth = 8;
  // completion status codes
  localparam int StatusNone = 0;
  localparam int StatusOk = 1;
  localparam int StatusReadError = 2;
  localparam int StatusWriteError = 3;
  localparam int StatusAborted = 4;

  // CH_STATUS fields
  typedef struct {
    bit          active;
    bit          stopped;
    bit          aborting;
    bit          error;
    bit          push_refused;
    int unsigned queued;
    int unsigned done_count;
    int unsigned credits;
  } ch_status_t;

  dma_reg_access                 acc;
  dl_common_tb_pkg::dl_tb_report rpt;
  int unsigned                   channels;
  int unsigned                   num_classes;
  logic [1:0]                    ch_class[];
  bit                            irq_done_en[];
  bit                            irq_err_en[];
  bit                            last_aborted;  // the last access was cut by a reset
  int unsigned                   refused;       // pushes answered err

  function new(dma_reg_access acc, int unsigned channels, int unsigned num_classes,
               dl_common_tb_pkg::dl_tb_report rpt);
    this.acc         = acc;
    this.channels    = channels;
    this.num_classes = num_classes;
    this.rpt         = rpt;
    ch_class         = new[channels];
    irq_done_en      = new[channels];
    irq_err_en       = new[channels];
    foreach (ch_class[ch]) ch_class[ch] = 2'd1;
  endfunction

  static function logic [11:0] ch_reg(int unsigned ch, logic [11:0] reg_offset);
    return RegChBase + RegChStep * 12'(ch) + reg_offset;
  endfunction

  task wr(logic [3:0] src, logic [11:0] offset, logic [31:0] data, output bit err);
    logic [31:0] unused;
    acc.access(src, offset, 1'b1, data, unused, err, last_aborted);
  endtask

  task rd(logic [3:0] src, logic [11:0] offset, output logic [31:0] data, output bit err);
    acc.access(src, offset, 1'b0, '0, data, err, last_aborted);
  endtask

  // A write or read that must not answer err (outside a reset).
  task wr_ok(logic [3:0] src, logic [11:0] offset, logic [31:0] data);
    bit err;
    wr(src, offset, data, err);
    if (!last_aborted) rpt.check(!err, $sformatf("write %h to offset %h answered err", data,
                                                 offset));
  endtask

  task rd_ok(logic [3:0] src, logic [11:0] offset, output logic [31:0] data);
    bit err;
    rd(src, offset, data, err);
    if (!last_aborted) rpt.check(!err, $sformatf("read of offset %h answered err", offset));
  endtask

  function ch_status_t decode_status(logic [31:0] v);
    ch_status_t s;
    s.active       = v[0];
    s.stopped      = v[1];
    s.aborting     = v[2];
    s.error        = v[3];
    s.push_refused = v[4];
    s.queued       = v[11:8];
    s.done_count   = v[15:12];
    s.credits      = v[19:16];
    return s;
  endfunction

  task status(logic [3:0] src, int unsigned ch, output ch_status_t s);
    logic [31:0] v;
    rd_ok(src, ch_reg(ch, ChStatus), v);
    s = decode_status(v);
  endtask

  // Channel setup after reset: class and interrupt enables of every channel.
  task setup(logic [3:0] src);
    for (int unsigned ch = 0; ch < channels; ch++) begin
      wr_ok(src, ch_reg(ch, ChCtrl), {22'd0, irq_err_en[ch], irq_done_en[ch], 6'd0,
                                      ch_class[ch]});
    end
  endtask

  // The staging registers of requester src.
  task stage(logic [3:0] src, dma_desc d);
    wr_ok(src, RegSrc, d.src);
    wr_ok(src, RegDst, d.dst);
    wr_ok(src, RegRowBytes, 32'(d.len));
    wr_ok(src, RegRows, 32'(d.rows));
    wr_ok(src, RegSrcStride, 32'(d.src_stride));
    wr_ok(src, RegDstStride, 32'(d.dst_stride));
  endtask

  // CH_PUSH with the descriptor's tag; err: refused.
  task push(logic [3:0] src, dma_desc d, output bit err);
    wr(src, ch_reg(d.ch, ChPush), {16'd0, d.tag}, err);
    if (err && !last_aborted) refused++;
  endtask

  // The oldest completion entry of ch, removed when there is one (status 0: none).
  task take(logic [3:0] src, int unsigned ch, output int status, output bit region,
            output logic [15:0] tag);
    logic [31:0] head;
    rd_ok(src, ch_reg(ch, ChDoneHead), head);
    status = int'(head[2:0]);
    region = head[3];
    tag    = head[31:16];
    if (last_aborted) begin
      status = StatusNone;
      return;
    end
    if (status != StatusNone) wr_ok(src, ch_reg(ch, ChDonePop), 32'h1);
    if (last_aborted) status = StatusNone;
  endtask

  task cmd(logic [3:0] src, int unsigned ch, logic [31:0] bits);
    wr_ok(src, ch_reg(ch, ChCmd), bits);
  endtask
endclass
