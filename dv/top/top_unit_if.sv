// top_unit_if: the top-level test bench's view of the event unit's and the work queues' ports
// inside dl_cluster (the register target ports of pages PageEvent, PageIrqCtrl and PageWq, park
// and withdraw, interrupt and event inputs, the core interrupt outputs, the push port), the
// cluster's internal core reset and per slot the sleep, wake and clock-gate enable and the
// fetch request, sampled by top_unit_monitor on the falling clk_core edge. Sized for the
// largest configuration; absent cores, queues and requesters are 0.
interface top_unit_if (
  input logic clk_core_i
);
  localparam int unsigned MaxSrcs = dl_pkg::MaxCores + 3;
  localparam int unsigned MaxQueues = 8;

  logic                                       present;  // the units are in the cluster
  logic                [                15:0] pages;  // their register pages (bit p)
  logic                                       rst_core_n;
  // register target ports: index 0 event page, 1 interrupt controller, 2 work queues
  logic                [                 2:0] req_valid;
  logic                [                 2:0] req_ready;
  dl_pkg::dl_reg_req_t [                 2:0] req;
  logic                [                 2:0] req_alias;
  logic                [                 2:0] rsp_valid;
  logic                [                 2:0] rsp_ready;
  dl_pkg::dl_reg_rsp_t [                 2:0] rsp;
  // blocking reads
  logic                [         MaxSrcs-1:0] event_park;
  logic                [         MaxSrcs-1:0] wq_park;
  logic                [         MaxSrcs-1:0] event_withdraw;
  logic                [         MaxSrcs-1:0] wq_withdraw;
  // event unit inputs and outputs
  logic                [                63:0] irq_lines;
  logic                [dl_pkg::MaxCores-1:0] core_helper;
  logic                [dl_pkg::MaxCores-1:0] helper_irq;
  logic                [dl_pkg::MaxCores-1:0] recovery_irq;
  logic                [                31:0] event_pulses;  // lines 8 .. 23 as the unit sees them
  dl_pkg::dl_irq_t     [dl_pkg::MaxCores-1:0] core_irq;
  logic                                       event_irq_host;  // host event buffer AND mask
  // work queues
  logic                                       push_valid;
  logic                                       push_ready;
  dl_pkg::dl_wq_push_t                        push;
  logic                                       push_rsp_valid;
  logic                                       push_rsp_err;
  logic                [       MaxQueues-1:0] wq_event;
  logic                                       wq_irq_host;
  // core slots
  logic                [dl_pkg::MaxCores-1:0] slot_sleep;
  logic                [dl_pkg::MaxCores-1:0] slot_wake;
  logic                [dl_pkg::MaxCores-1:0] slot_clock_en;
  logic                [dl_pkg::MaxCores-1:0] fetch_valid;
endinterface
