// top_test_irq_bits: the host interrupt bits of cluster control from the slave port, out of
// reset with the cores idle and no interrupt source active. The registers document defines
// IRQ_STATUS bits 0 .. 4 (redundancy unit, recovery unit, work queues, DMA, event unit), the
// other bits read 0; IRQ_SET sets status bits, IRQ_STATUS clears by writing 1, and irq_host_o is
// the registered OR of (status AND enable). The test keeps its own copy of both registers from
// those rules and checks every read against it (all 32 bits) and against the cluster model's
// prediction; it samples irq_host_o every core cycle against the same rules: during a write
// only the old or the new level (and no change where both are equal), at the first core cycle
// after the write's B response the new level (the write takes effect and the output register
// follows before the response leaves), then the same level for 20 more cycles. Steps: IRQ_SET
// = 0x20, IRQ_ENABLE = 0xFFFF_FFE0 (nothing set, irq_host_o low); IRQ_ENABLE all ones and
// IRQ_SET = 0xFFFF_FFE0; IRQ_SET all ones (status 0x1F); each defined bit enabled alone (rise)
// and disabled (fall); all enabled, RW1C clears bit by bit (fall at the last), and a disable
// with status set (fall). Then the cores run their programs and the end checks follow.
class top_test_irq_bits extends top_test_base;
  // Registers document, cluster control (page 0x0)
  localparam logic [11:0] RegIrqStatus = 12'h030;
  localparam logic [11:0] RegIrqEnable = 12'h034;
  localparam logic [11:0] RegIrqSet = 12'h038;
  localparam logic [31:0] IrqDefined = 32'h0000_001F;
  localparam int unsigned HoldCycles = 20;

  chandle                        model;
  dl_common_tb_pkg::dl_tb_report irpt;
  // the document's values of IRQ_STATUS and IRQ_ENABLE
  logic                   [31:0] doc_status;
  logic                   [31:0] doc_enable;
  // the monitor's state: a write in flight may move irq_host_o from level_old to level_new
  bit                            watching;
  bit                            in_flight;
  bit                            level_old;
  bit                            level_new;
  int unsigned                   changes;
  longint                        write_start;
  longint                        sampled;
  int unsigned                   rises;
  int unsigned                   falls;
  int unsigned                   reads_done;
  int unsigned                   writes_done;

  function new(top_cfg cfg);
    super.new(cfg);
    model = env.host_sb.model;
    irpt  = new("irq_bits");
  endfunction

  function bit doc_level();
    return |(doc_status & doc_enable);
  endfunction

  function logic [63:0] addr(logic [11:0] offset);
    return cfg.slv_reg(dl_pkg::PageClusterCtrl, offset);
  endfunction

  static function string reg_name(logic [11:0] offset);
    case (offset)
      RegIrqStatus: return "IRQ_STATUS";
      RegIrqEnable: return "IRQ_ENABLE";
      RegIrqSet: return "IRQ_SET";
      default: return $sformatf("offset %h", offset);
    endcase
  endfunction

  // irq_host_o every core cycle: the document's level outside writes; within a write the old or
  // the new level and at most one change (none where they are equal).
  task monitor();
    logic last;
    last = env.ctrl.irq_host;
    while (watching) begin
      @(negedge env.ctrl.clk_core_i);
      if (!watching) break;
      sampled++;
      if (in_flight) begin
        irpt.check((env.ctrl.irq_host === level_old) || (env.ctrl.irq_host === level_new),
                   $sformatf("cycle %0d: irq_host_o %b during a write (from %b to %b)",
                             env.ctrl.cycle, env.ctrl.irq_host, level_old, level_new));
        if (env.ctrl.irq_host !== last) begin
          changes++;
          if (env.ctrl.irq_host === 1'b1) begin
            $display("[%0t] irq_bits: irq_host_o rose %0d core cycles after the write was sent",
                     $time, env.ctrl.cycle - write_start);
          end
        end
      end else begin
        irpt.check(env.ctrl.irq_host === doc_level(), $sformatf(
                   "cycle %0d: irq_host_o %b, the document gives %b (status %h, enable %h)",
                   env.ctrl.cycle, env.ctrl.irq_host, doc_level(), doc_status, doc_enable));
      end
      last = env.ctrl.irq_host;
    end
  endtask

  // irq_host_o at want for HoldCycles core cycles, sampled every cycle.
  task hold(bit want, string what);
    repeat (HoldCycles) begin
      @(negedge env.ctrl.clk_core_i);
      irpt.check(env.ctrl.irq_host === want, $sformatf(
                 "cycle %0d, after %s: irq_host_o %b, expected %b", env.ctrl.cycle, what,
                 env.ctrl.irq_host, want));
    end
  endtask

  // A host write to one of the three registers; the document's effect on the copy, then the
  // level checks.
  task wr(logic [11:0] offset, logic [31:0] data);
    logic [1:0] resp;
    string      what;
    what      = $sformatf("%s = %h", reg_name(offset), data);
    level_old = doc_level();
    case (offset)
      RegIrqSet: doc_status = doc_status | (data & IrqDefined);
      RegIrqStatus: doc_status = doc_status & ~data;
      RegIrqEnable: doc_enable = data & IrqDefined;
      default: irpt.error({"not a host interrupt register: ", what});
    endcase
    level_new   = doc_level();
    changes     = 0;
    write_start = env.ctrl.cycle;
    in_flight   = 1'b1;
    env.host.write32(addr(offset), data, resp);
    writes_done++;
    irpt.check(resp === 2'b00, $sformatf("%s: BRESP %0d, expected OKAY", what, resp));
    // the first core cycle after the B response: the new level already
    @(negedge env.ctrl.clk_core_i);
    irpt.check(env.ctrl.irq_host === level_new, $sformatf(
               "cycle %0d, after %s: irq_host_o %b at the write's response, expected %b",
               env.ctrl.cycle, what, env.ctrl.irq_host, level_new));
    in_flight = 1'b0;
    irpt.check(changes <= ((level_old != level_new) ? 1 : 0), $sformatf(
               "%s: irq_host_o changed %0d times during the write (from %b to %b)", what,
               changes, level_old, level_new));
    irpt.check(dl_cluster_model_irq_host(model) === level_new, $sformatf(
               "after %s: the model's irq_host_o %b, the document gives %b", what,
               dl_cluster_model_irq_host(model), level_new));
    if (level_new && !level_old) rises++;
    if (!level_new && level_old) falls++;
    hold(level_new, what);
  endtask

  // A host read of one of the three registers: every bit against the document's value and
  // against the model's prediction (which the scoreboard compares with the read as well).
  task rd(logic [11:0] offset);
    logic [31:0] got;
    logic [31:0] want;
    logic [ 1:0] resp;
    int          value;
    int          mask;
    int          lo;
    int          hi;
    bit          range;
    case (offset)
      RegIrqStatus: want = doc_status;
      RegIrqEnable: want = doc_enable;
      default: want = 32'h0;  // IRQ_SET is write-only
    endcase
    env.host.read32(addr(offset), got, resp);
    reads_done++;
    irpt.check(resp === 2'b00, $sformatf("%s read: RRESP %0d, expected OKAY", reg_name(offset),
                                         resp));
    irpt.check(got === want, $sformatf("%s reads %h, the registers document gives %h",
                                       reg_name(offset), got, want));
    // the scoreboard has taken this read's prediction from the model (lane = address bit 2)
    dl_cluster_model_lane(model, int'(offset[2]), value, mask, range, lo, hi);
    irpt.check(!range && (32'(mask) == 32'hFFFF_FFFF) && (32'(value) == want), $sformatf(
               "%s: the model predicts %h under mask %h (range %b), the document gives %h",
               reg_name(offset), value, mask, range, want));
  endtask

  virtual task body();
    int unsigned regs_before;
    doc_status  = '0;
    doc_enable  = '0;
    sampled     = 0;
    rises       = 0;
    falls       = 0;
    reads_done  = 0;
    writes_done = 0;
    in_flight   = 1'b0;
    watching    = 1'b1;
    regs_before = env.host_sb.regs_checked;
    fork
      monitor();
    join_none
    hold(1'b0, "reset");
    rd(RegIrqStatus);
    rd(RegIrqEnable);
    // the reported input: a bit above the sources, then every enable above them
    wr(RegIrqSet, 32'h0000_0020);
    rd(RegIrqStatus);
    wr(RegIrqEnable, 32'hFFFF_FFE0);
    rd(RegIrqEnable);
    rd(RegIrqStatus);
    // every enable written: only the defined bits hold; the bits above them set nothing
    wr(RegIrqEnable, 32'hFFFF_FFFF);
    rd(RegIrqEnable);
    wr(RegIrqSet, 32'hFFFF_FFE0);
    rd(RegIrqStatus);
    wr(RegIrqEnable, 32'h0);
    rd(RegIrqEnable);
    // every status bit set: exactly the five defined ones, irq_host_o low while none is enabled
    wr(RegIrqSet, 32'hFFFF_FFFF);
    rd(RegIrqStatus);
    rd(RegIrqSet);
    wr(RegIrqEnable, 32'hFFFF_FFE0);
    rd(RegIrqEnable);
    rd(RegIrqStatus);
    // each defined bit enabled alone (rise), with the bits above it (no change), disabled (fall)
    for (int i = 0; i < 5; i++) begin
      wr(RegIrqEnable, 32'(1) << i);
      rd(RegIrqEnable);
      wr(RegIrqEnable, (32'(1) << i) | 32'hFFFF_FFE0);
      rd(RegIrqEnable);
      wr(RegIrqEnable, 32'h0);
      rd(RegIrqEnable);
    end
    // every bit enabled; the bits above the sources clear nothing; RW1C clears one bit at a
    // time, the last one lets irq_host_o fall
    wr(RegIrqEnable, 32'h0000_001F);
    wr(RegIrqStatus, 32'hFFFF_FFE0);
    rd(RegIrqStatus);
    for (int i = 0; i < 5; i++) begin
      wr(RegIrqStatus, 32'(1) << i);
      rd(RegIrqStatus);
    end
    // set again, then a disable with the status still set lets it fall; clear
    wr(RegIrqSet, 32'h0000_001F);
    rd(RegIrqStatus);
    wr(RegIrqEnable, 32'h0);
    rd(RegIrqEnable);
    wr(RegIrqStatus, 32'hFFFF_FFFF);
    rd(RegIrqStatus);
    watching = 1'b0;
    irpt.check(sampled > longint'(HoldCycles * writes_done), $sformatf(
               "irq_host_o sampled in %0d cycles only", sampled));
    irpt.check((rises == 7) && (falls == 7), $sformatf(
               "%0d rises and %0d falls of irq_host_o expected by the document, 7 of each wanted",
               rises, falls));
    irpt.check(env.host_sb.regs_checked >= regs_before + reads_done, $sformatf(
               "the scoreboard compared %0d register reads of %0d",
               env.host_sb.regs_checked - regs_before, reads_done));
    $display("irq_bits: %0d writes, %0d reads, irq_host_o sampled in %0d core cycles, %0d %s",
             writes_done, reads_done, sampled, rises, "rises and falls as the document gives");
    env.boot();
    env.wait_cores();
  endtask
endclass
