// top_inject_if: the test bench's view of the redundancy unit's boundary in the cluster and its
// upset requests. tb_top drives the observed signals from the cluster's hierarchy: per core the
// output bundle (between dl_core and dl_hmr), the input bundle the core receives, its hold
// input and its gated clock; per slot the bundle its L0 and data router receive from dl_hmr,
// the slot's own input bundle, the data router's scratchpad, register-bus and fabric request
// lines, the slot's reservation clear and its L0's invalidate when its core leaves a group.
// Upsets are served by tb_top just after a rising clk_core edge: force_req[c] forces core c's
// whole output bundle to its value of that cycle XOR force_mask until just after the next edge
// (one cycle); force_need_data waits for a cycle where that core presents a data request,
// force_need_fetch for one where it presents a fetch request.
// rf_req[c] inverts bit rf_bit of register rf_reg of core c's register file once. force_cycle
// and rf_cycle give the cycle (ctrl.cycle) in which each took effect.
// Recovery view: per core its clear input, its restore port (valid and payload) and the valids
// of the fetch and data responses at its own ports ([1] fetch, [0] data). Pipeline
// upset: pipe_req[c] inverts bit pipe_bit of one field of core c's EX/MEM register (pipe_field
// 0: the result of a register-writing, non-load instruction; 1: the address of a data access;
// 2: the store data of a store) in the first cycle where such an instruction is there.
// Backup upset: bk_req[g] inverts the bits of bk_mask in word bk_word of backup set g (the
// recovery unit's words, as its document names them); served by tb_top where the unit exists.
// Recovery page view: the register request the recovery unit takes (valid, ready and the
// request's offset, write flag, byte enables and data), read here from tb_top's cluster
// instance by hierarchical name, so that a test knows the cycle in which its host write to the
// page (RESYNC) takes effect: the cycle after the request is accepted. The same view of the
// redundancy unit's page (hmr_reg_*), for the cycle in which a mode request takes effect. The
// replay log's entry count of group slot 0 (rec_log_entries0), for the cycle in which a split
// flushes it (a register read comes later, when the split cores may have logged again). The
// redundancy unit's release input (group_release_i, from the recovery unit) and its group event
// output, per group slot, by hierarchical name as well.
interface top_inject_if (
    input logic clk_core_i
);
  localparam int unsigned MaxCores = dl_pkg::MaxCores;

  // observed (driven by tb_top)
  dl_hmr_pkg::core_out_t [MaxCores-1:0] core_out;
  dl_hmr_pkg::core_in_t  [MaxCores-1:0] core_in;
  logic                  [MaxCores-1:0] core_hold;
  logic                  [MaxCores-1:0] core_clk;
  dl_hmr_pkg::core_out_t [MaxCores-1:0] slot_out;
  dl_hmr_pkg::core_in_t  [MaxCores-1:0] slot_in;
  logic                  [MaxCores-1:0] spm_req_valid;
  logic                  [MaxCores-1:0] spm_gnt;
  logic                  [MaxCores-1:0] spm_cancel;
  logic                  [MaxCores-1:0] reg_req_valid;
  logic                  [MaxCores-1:0] fab_req_valid;
  logic                  [MaxCores-1:0] resv_clear;
  logic                  [MaxCores-1:0] l0_inval;
  logic                  [MaxCores-1:0] core_clear;
  logic                  [MaxCores-1:0] l0_kill;
  logic                  [MaxCores-1:0] reg_req_ready;
  logic                  [MaxCores-1:0] reg_rsp_valid;
  logic                  [MaxCores-1:0] fab_gnt;
  logic                  [MaxCores-1:0] fab_rsp_valid;
  logic                  [MaxCores-1:0] restore_valid;
  dl_pkg::dl_restore_t   [MaxCores-1:0] restore;
  logic                  [MaxCores-1:0][1:0] core_rsp_valid;

  // bundle upset request (set by the test, served and cleared by tb_top)
  logic                  [MaxCores-1:0] force_req;
  dl_hmr_pkg::core_out_t                force_mask;
  bit                                   force_need_data;
  bit                                   force_need_fetch;
  longint                               force_cycle;
  bit                                   force_done;

  // register-file upset request
  logic                  [MaxCores-1:0] rf_req;
  int unsigned                          rf_reg;
  int unsigned                          rf_bit;
  longint                               rf_cycle;
  bit                                   rf_done;

  // pipeline-register upset request
  logic                  [MaxCores-1:0] pipe_req;
  int unsigned                          pipe_field;
  int unsigned                          pipe_bit;
  longint                               pipe_cycle;
  bit                                   pipe_done;

  // backup-word upset request (one per group slot)
  logic                  [MaxCores-1:0] bk_req;
  int unsigned                          bk_word;
  logic                  [63:0]         bk_mask;
  longint                               bk_cycle;
  bit                                   bk_done;

  // recovery page request (observed)
  logic                                 rec_reg_valid;
  logic                                 rec_reg_ready;
  logic                  [11:0]         rec_reg_offset;
  logic                                 rec_reg_we;
  logic                  [3:0]          rec_reg_be;
  logic                  [31:0]         rec_reg_wdata;
  assign rec_reg_valid  = tb_top.u_dut.u_recovery.reg_req_valid_i;
  assign rec_reg_ready  = tb_top.u_dut.u_recovery.reg_req_ready_o;
  assign rec_reg_offset = 12'(tb_top.u_dut.u_recovery.reg_req_i.offset);
  assign rec_reg_we     = tb_top.u_dut.u_recovery.reg_req_i.we;
  assign rec_reg_be     = tb_top.u_dut.u_recovery.reg_req_i.be;
  assign rec_reg_wdata  = tb_top.u_dut.u_recovery.reg_req_i.wdata;
  // replay log of group slot 0 (observed)
  logic                  [3:0]          rec_log_entries0;
  assign rec_log_entries0 = 4'(tb_top.u_dut.u_recovery.entries[0]);

  // redundancy unit page request (observed)
  logic                                 hmr_reg_valid;
  logic                                 hmr_reg_ready;
  logic                  [11:0]         hmr_reg_offset;
  logic                                 hmr_reg_we;
  logic                  [3:0]          hmr_reg_be;
  logic                  [31:0]         hmr_reg_wdata;
  assign hmr_reg_valid  = tb_top.u_dut.u_hmr.reg_req_valid_i;
  assign hmr_reg_ready  = tb_top.u_dut.u_hmr.reg_req_ready_o;
  assign hmr_reg_offset = 12'(tb_top.u_dut.u_hmr.reg_req_i.offset);
  assign hmr_reg_we     = tb_top.u_dut.u_hmr.reg_req_i.we;
  assign hmr_reg_be     = tb_top.u_dut.u_hmr.reg_req_i.be;
  assign hmr_reg_wdata  = tb_top.u_dut.u_hmr.reg_req_i.wdata;

  // the redundancy unit's release input and its group event, per group slot (observed)
  logic                  [MaxCores/2-1:0] group_release;
  logic                  [MaxCores/2-1:0] group_event;
  assign group_release = (MaxCores / 2)'(tb_top.u_dut.group_release);
  assign group_event   = (MaxCores / 2)'(tb_top.u_dut.hmr_group_event);

  initial begin
    force_req       = '0;
    force_mask      = '0;
    force_need_data = 1'b0;
    force_need_fetch = 1'b0;
    force_cycle     = -1;
    force_done      = 1'b0;
    rf_req          = '0;
    rf_reg          = 0;
    rf_bit          = 0;
    rf_cycle        = -1;
    rf_done         = 1'b0;
    pipe_req        = '0;
    pipe_field      = 0;
    pipe_bit        = 0;
    pipe_cycle      = -1;
    pipe_done       = 1'b0;
    bk_req          = '0;
    bk_word         = 0;
    bk_mask         = '0;
    bk_cycle        = -1;
    bk_done         = 1'b0;
  end
endinterface
