// top_unit_monitor: compares the event unit, the interrupt controller and the work queues with
// their cycle models (C++ over DPI, dv/model/event_page.h, irq_ctrl_page.h, wq_page.h) on the
// cluster model's handle, cycle by cycle at the units' ports inside dl_cluster (top_unit_if).
// Every falling clk_core edge out of the cluster's core reset: the outputs of the cycle against
// the model (each core's interrupt inputs, park, the queues' events, host interrupt and push
// responses); then the cycle's accepted requests and responses of the three register targets
// (every response compared with the model's answer: register values, pops' descriptors,
// barrier releases, event waits, claims, retries), the accepted pushes (the model's drop
// decision also goes to the cluster model for the push burst's B), the interrupt lines and
// event inputs, and one model step per page with the withdraw levels. It also keeps the cycle
// stamps the measurements use (interrupt line to core input, release to fetch).
import "DPI-C" function void dl_cluster_model_add_units(
  chandle h,
  int num_barriers,
  int queue_depth,
  int num_srcs
);
import "DPI-C" function bit dl_unit_present(
  chandle h,
  int page
);
import "DPI-C" function void dl_unit_request(
  chandle h,
  int page,
  int src,
  int offset,
  bit we,
  int be,
  int wdata,
  bit try_only,
  bit alias_flag,
  longint cycle
);
import "DPI-C" function string dl_unit_response(
  chandle h,
  int page,
  int src,
  int rdata,
  bit err,
  longint cycle
);
import "DPI-C" function string dl_unit_step(
  chandle h,
  int page,
  longint cycle,
  int withdraw
);
import "DPI-C" function int dl_unit_park(
  chandle h,
  int page
);
import "DPI-C" function void dl_cluster_model_apply_unit_sources(chandle h);
import "DPI-C" function void dl_cluster_model_push_result(
  chandle h,
  bit err
);
import "DPI-C" function bit dl_cluster_model_result_missing(chandle h);
import "DPI-C" function void dl_event_set_inputs(
  chandle h,
  int pulses,
  int helper_irq,
  int recovery_irq,
  int helper
);
import "DPI-C" function void dl_irq_set_lines(
  chandle h,
  longint lines
);
import "DPI-C" function int dl_event_irq(
  chandle h,
  int slot
);
import "DPI-C" function longint dl_event_mtime(chandle h);
import "DPI-C" function bit dl_event_irq_host(chandle h);
import "DPI-C" function int dl_irq_top(
  chandle h,
  int t
);
import "DPI-C" function longint dl_irq_pending(chandle h);
import "DPI-C" function longint dl_irq_claims(chandle h);
import "DPI-C" function bit dl_wq_push(
  chandle h,
  int queue_index,
  longint data
);
import "DPI-C" function int dl_wq_event(chandle h);
import "DPI-C" function bit dl_wq_irq(chandle h);
import "DPI-C" function longint dl_wq_pops_of(
  chandle h,
  int q
);
import "DPI-C" function longint dl_wq_pops_by(
  chandle h,
  int c
);
import "DPI-C" function int dl_wq_occupancy(
  chandle h,
  int q
);
import "DPI-C" function longint dl_wq_stored(chandle h);
import "DPI-C" function longint dl_wq_dropped(chandle h);

class top_unit_monitor;
  localparam int PageEvent = 3;
  localparam int PageIrqCtrl = 4;
  localparam int PageWq = 5;
  int unsigned max_errors;

  top_cfg cfg;
  virtual top_unit_if vif;
  chandle model;
  dl_common_tb_pkg::dl_tb_report rpt;
  int unsigned num_srcs;
  logic [31:0] src_mask;  // requesters present
  logic [31:0] queue_mask;  // queues present
  longint cycle;  // core cycles out of the core reset
  bit active;
  bit trace;  // +unit_trace: print every access (debugging)
  logic [31:0] park_trace_event;
  logic [31:0] park_trace_wq;
  // the cluster model's host-interrupt level of the last four cycles (the units' sources
  // change it on their own; cluster control's status and output registers follow two cycles
  // later)
  logic [3:0] irq_model_hist;
  int unsigned errors;
  // the push of the last cycle, whose response is due now
  bit push_due;
  bit push_err_due;
  // statistics
  longint requests[3];
  longint responses[3];
  longint host_compared;  // responses to the slave port's register path compared
  longint pushes;
  longint pushes_dropped;
  longint push_first_cycle;
  longint push_last_cycle;
  longint pops_seen;
  longint pop_first_cycle;
  longint pop_last_cycle;
  longint irq_cycles_checked;
  // cycle stamps: the first cycle each core's external interrupt input was 1 since it was 0,
  // the last falling edge of park per core, the first fetch request after it
  longint ext_rise[dl_pkg::MaxCores];
  longint park_fall[dl_pkg::MaxCores];
  longint fetch_after[dl_pkg::MaxCores];
  logic [dl_pkg::MaxCores-1:0] ext_last;
  logic [dl_pkg::MaxCores-1:0] park_last;
  // the last accepted request of each requester per target port (for the classification of
  // its response) and whether it parked
  localparam int MaxSrcs = dl_pkg::MaxCores + 3;
  logic        [                11:0] last_offset   [      3] [MaxSrcs];
  bit                                 last_we       [      3] [MaxSrcs];
  bit                                 last_alias    [      3] [MaxSrcs];
  longint                             last_accept   [      3] [MaxSrcs];
  bit                                 last_parked   [      3] [MaxSrcs];
  // claims that returned a line, per requester; completes (IC_CLAIM writes) per requester
  longint                             claims_valid  [MaxSrcs];
  longint                             claims_empty  [MaxSrcs];
  // descriptors popped: requester and low word, in response order
  int unsigned                        pop_src       [      $];
  logic        [                31:0] pop_low       [      $];
  // descriptors the model stored (pushes it did not drop), in push order, and the core cycle
  // of every accepted push
  logic        [                63:0] push_stored   [      $];
  longint                             push_cycle    [      $];
  longint                             pops_retry;
  longint                             pops_empty;
  // barrier releases: the completing read's acceptance cycle a, the cores that were parked at
  // that barrier; per release the cycles from a to the last park fall and to the last
  // sleeper's first fetch
  bit                                 rel_open;
  longint                             rel_a;
  logic        [dl_pkg::MaxCores-1:0] rel_set;
  longint                             rel_count;
  longint                             rel_park_max;
  longint                             rel_park_min;
  longint                             rel_fetch_max;
  longint                             rel_fetch_min;
  longint                             rel_fetch_sum;

  function new(top_cfg cfg, virtual top_unit_if vif, chandle model);
    this.cfg   = cfg;
    this.vif   = vif;
    this.model = model;
    rpt        = new("unit_monitor");
    num_srcs   = dl_pkg::dl_reg_srcs(cfg.cfg);
    src_mask   = 32'((64'(1) << num_srcs) - 1);
    queue_mask = 32'((64'(1) << cfg.cfg.NumQueues) - 1);
    dl_cluster_model_add_units(model, cfg.cfg.NumBarriers, cfg.cfg.QueueDepth, num_srcs);
    active     = 1'b0;
    trace      = $test$plusargs("unit_trace");
    max_errors = 20;
    void'($value$plusargs("unit_max_errors=%d", max_errors));
    errors           = 0;
    push_first_cycle = -1;
    pop_first_cycle  = -1;
    rel_open         = 1'b0;
    rel_count        = 0;
    rel_park_max     = -1;
    rel_park_min     = -1;
    rel_fetch_max    = -1;
    rel_fetch_min    = -1;
    rel_fetch_sum    = 0;
    foreach (ext_rise[c]) begin
      ext_rise[c]    = -1;
      park_fall[c]   = -1;
      fetch_after[c] = -1;
    end
  endfunction

  function bit present();
    return vif.present === 1'b1;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_errors) rpt.error($sformatf("cycle %0d: %s", cycle, msg));
    else rpt.check(1'b0, msg);
  endfunction

  function int page_of(int port);
    return (port == 0) ? PageEvent : (port == 1) ? PageIrqCtrl : PageWq;
  endfunction

  function void compare_outputs();
    logic [dl_pkg::MaxCores-1:0] ext_now;
    logic [dl_pkg::MaxCores-1:0] park_now;
    int unsigned n;
    n = cfg.num_cores;
    for (int unsigned s = 0; s < n; s++) begin
      logic [18:0] want;
      logic [18:0] got;
      want = 19'(dl_event_irq(model, int'(s)));
      got  = vif.core_irq[s];
      if (got !== want) begin
        fail($sformatf(
             "core %0d interrupt inputs {sw,timer,ext,platform} %h, the model %h", s, got, want));
      end
      ext_now[s]  = got[16];
      park_now[s] = vif.event_park[s] | vif.wq_park[s];
      if (vif.event_park[s]) last_parked[0][s] = 1'b1;
      if (vif.wq_park[s]) last_parked[2][s] = 1'b1;
    end
    irq_cycles_checked++;
    if (trace && ((vif.event_park != park_trace_event) || (vif.wq_park != park_trace_wq) ||
                  (vif.event_withdraw != '0))) begin
      $display("[unit %0d] park event %b wq %b (model %b %b), withdraw event %b", cycle,
               vif.event_park, vif.wq_park, dl_unit_park(model, PageEvent), dl_unit_park(
               model, PageWq), vif.event_withdraw);
      park_trace_event = vif.event_park;
      park_trace_wq    = vif.wq_park;
    end
    begin
      logic [31:0] got_park;
      logic [31:0] want_park;
      logic [31:0] got_event;
      logic [31:0] want_event;
      got_park  = 32'(vif.event_park) & src_mask;
      want_park = 32'(dl_unit_park(model, PageEvent)) & src_mask;
      if (got_park !== want_park) begin
        fail($sformatf("event park_o %b, the model %b", got_park, want_park));
      end
      got_park  = 32'(vif.wq_park) & src_mask;
      want_park = 32'(dl_unit_park(model, PageWq)) & src_mask;
      if (got_park !== want_park) begin
        fail($sformatf("work-queue park_o %b, the model %b", got_park, want_park));
      end
      got_event  = 32'(vif.wq_event) & queue_mask;
      want_event = 32'(dl_wq_event(model)) & queue_mask;
      if (got_event !== want_event) begin
        fail($sformatf("work-queue event_o %b, the model %b", got_event, want_event));
      end
    end
    if (vif.event_irq_host !== dl_event_irq_host(model)) begin
      fail($sformatf(
           "event irq_host_o %b, the model %b", vif.event_irq_host, dl_event_irq_host(model)));
    end
    if (vif.wq_irq_host !== dl_wq_irq(model)) begin
      fail($sformatf("work-queue irq_host_o %b, the model %b", vif.wq_irq_host, dl_wq_irq(model)));
    end
    if (vif.push_rsp_valid !== push_due) begin
      fail($sformatf("push response valid %b, expected %b", vif.push_rsp_valid, push_due));
    end else if (push_due && (vif.push_rsp_err !== push_err_due)) begin
      fail($sformatf("push response err %b, the model expects %b", vif.push_rsp_err, push_err_due));
    end
    // cycle stamps
    for (int unsigned s = 0; s < n; s++) begin
      if (ext_now[s] && !ext_last[s]) ext_rise[s] = cycle;
      if (!park_now[s] && park_last[s]) begin
        park_fall[s]   = cycle;
        fetch_after[s] = -1;
      end
      if (vif.fetch_valid[s] && (park_fall[s] >= 0) && (fetch_after[s] < 0)) begin
        fetch_after[s] = cycle;
      end
    end
    ext_last  = ext_now;
    park_last = park_now;
    follow_release();
  endfunction

  // A barrier wait: BAR_WAIT[b] at 0x108 + 0x10 b of the page or of the alias event window.
  function bit is_bar_wait(logic [11:0] off);
    return (off >= 12'h100) && (off < 12'h100 + 12'(16 * cfg.cfg.NumBarriers)) &&
        (off[3:0] == 4'h8);
  endfunction

  // A pop read of the requester's own pop block (page 0x400 + 0x80 c or the alias window):
  // POP, TRYPOP, QPOP[q], QTRYPOP[q].
  function bit is_pop(int src, logic [11:0] off, bit alias_flag);
    logic [6:0] o;
    if (alias_flag) begin
      if (off >= 12'h080) return 1'b0;
    end else begin
      if ((off < 12'h400) || (int'((off - 12'h400) >> 7) != src)) return 1'b0;
    end
    o = off[6:0];
    return (o == 7'h00) || (o == 7'h04) || ((o >= 7'h20) && (o < 7'h60));
  endfunction

  function void classify(int port, int src, logic [31:0] rdata, bit err);
    logic [11:0] off;
    if (src >= MaxSrcs) return;
    off = last_offset[port][src];
    if (last_we[port][src] || err) return;
    case (port)
      0: begin
        // the read that completes a barrier is answered at once with 0
        if (is_bar_wait(off) && (rdata == 0) && !last_parked[0][src] && (src < cfg.num_cores)) begin
          rel_a   = last_accept[0][src];
          rel_set = '0;
          for (int unsigned c = 0; c < cfg.num_cores; c++) begin
            if ((c != src) && (park_fall[c] >= rel_a) && last_parked[0][c] &&
                (last_offset[0][c] == off)) begin
              rel_set[c] = 1'b1;
            end
          end
          rel_open = (rel_set != '0);
        end
      end
      1: begin
        // IC_CLAIM at 0x20C + 0x20 t of the page or 0x00C of the alias window
        if ((last_alias[1][src] && (off == 12'h00C)) ||
            (!last_alias[1][src] && (off >= 12'h200) && (off[4:0] == 5'h0C))) begin
          if (rdata[31]) claims_valid[src]++;
          else claims_empty[src]++;
        end
      end
      default: begin
        if (is_pop(src, off, last_alias[2][src])) begin
          if (rdata != dl_pkg::RegRetryValue) begin
            pop_src.push_back(src);
            pop_low.push_back(rdata);
            pops_seen++;
            if (pop_first_cycle < 0) pop_first_cycle = cycle;
            pop_last_cycle = cycle;
          end else begin
            pops_retry++;
          end
        end
      end
    endcase
  endfunction

  // Closes a barrier-release measurement once every released sleeper has fetched.
  function void follow_release();
    longint park_max;
    longint fetch_max;
    if (!rel_open) return;
    park_max  = -1;
    fetch_max = -1;
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      if (!rel_set[c]) continue;
      if (fetch_after[c] < 0) return;
      if (park_fall[c] - rel_a > park_max) park_max = park_fall[c] - rel_a;
      if (fetch_after[c] - rel_a > fetch_max) fetch_max = fetch_after[c] - rel_a;
    end
    rel_open = 1'b0;
    rel_count++;
    rel_fetch_sum += fetch_max;
    if ((rel_park_max < 0) || (park_max > rel_park_max)) rel_park_max = park_max;
    if ((rel_park_min < 0) || (park_max < rel_park_min)) rel_park_min = park_max;
    if ((rel_fetch_max < 0) || (fetch_max > rel_fetch_max)) rel_fetch_max = fetch_max;
    if ((rel_fetch_min < 0) || (fetch_max < rel_fetch_min)) rel_fetch_min = fetch_max;
  endfunction

  function void take_accesses();
    for (int port = 0; port < 3; port++) begin
      int page;
      page = page_of(port);
      if (vif.rsp_valid[port] && vif.rsp_ready[port]) begin
        string msg;
        msg = dl_unit_response(model, page, int'(vif.rsp[port].src), int'(vif.rsp[port].rdata),
                               vif.rsp[port].err, cycle);
        responses[port]++;
        if (int'(vif.rsp[port].src) == int'(cfg.num_cores)) host_compared++;
        if (msg != "") fail(msg);
        classify(port, int'(vif.rsp[port].src), vif.rsp[port].rdata, vif.rsp[port].err);
        if (trace) begin
          $display("[unit %0d] page %0d rsp src %0d rdata %h err %b", cycle, page,
                   vif.rsp[port].src, vif.rsp[port].rdata, vif.rsp[port].err);
        end
      end
      if (vif.req_valid[port] && vif.req_ready[port]) begin
        dl_unit_request(model, page, int'(vif.req[port].src), int'(vif.req[port].offset),
                        vif.req[port].we, int'(vif.req[port].be), int'(vif.req[port].wdata),
                        vif.req[port].try_only, vif.req_alias[port], cycle);
        requests[port]++;
        if (trace) begin
          $display("[unit %0d] page %0d req src %0d off %h we %b be %h wdata %h try %b alias %b",
                   cycle, page, vif.req[port].src, vif.req[port].offset, vif.req[port].we,
                   vif.req[port].be, vif.req[port].wdata, vif.req[port].try_only,
                   vif.req_alias[port]);
        end
        if (int'(vif.req[port].src) < MaxSrcs) begin
          last_offset[port][vif.req[port].src] = vif.req[port].offset;
          last_we[port][vif.req[port].src]     = vif.req[port].we;
          last_alias[port][vif.req[port].src]  = vif.req_alias[port];
          last_accept[port][vif.req[port].src] = cycle;
          last_parked[port][vif.req[port].src] = 1'b0;
        end
      end
    end
    push_due = 1'b0;
    if (vif.push_valid && vif.push_ready) begin
      push_err_due = dl_wq_push(model, int'(vif.push.queue_idx), longint'(vif.push.data));
      dl_cluster_model_push_result(model, push_err_due);
      if (!push_err_due) push_stored.push_back(64'(vif.push.data));
      push_cycle.push_back(cycle);
      push_due = 1'b1;
      pushes++;
      if (push_err_due) pushes_dropped++;
      if (push_first_cycle < 0) push_first_cycle = cycle;
      push_last_cycle = cycle;
    end
  endfunction

  function void step_models();
    string msg;
    logic [31:0] core_mask;
    core_mask = 32'((64'(1) << cfg.num_cores) - 1);
    dl_event_set_inputs(model, int'(vif.event_pulses), int'(32'(vif.helper_irq) & core_mask),
                        int'(32'(vif.recovery_irq) & core_mask),
                        int'(32'(vif.core_helper) & core_mask));
    dl_irq_set_lines(model, longint'(vif.irq_lines));
    msg = dl_unit_step(model, PageEvent, cycle, int'(32'(vif.event_withdraw) & src_mask));
    if (msg != "") fail(msg);
    msg = dl_unit_step(model, PageIrqCtrl, cycle, 0);
    if (msg != "") fail(msg);
    msg = dl_unit_step(model, PageWq, cycle, int'(32'(vif.wq_withdraw) & src_mask));
    if (msg != "") fail(msg);
    dl_cluster_model_apply_unit_sources(model);
    irq_model_hist = {irq_model_hist[2:0], dl_cluster_model_irq_host(model)};
  endfunction

  // Whether the cluster model's host-interrupt level was level in one of the last four cycles.
  function bit irq_recent(logic level);
    if (!active) return 1'b0;
    foreach (irq_model_hist[i]) begin
      if (irq_model_hist[i] === level) return 1'b1;
    end
    return 1'b0;
  endfunction

  task run();
    if (!present()) return;
    forever begin
      @(negedge vif.clk_core_i);
      if (vif.rst_core_n !== 1'b1) begin
        // the scoreboard resets the cluster model (its pages) with the cluster reset
        active    = 1'b0;
        cycle     = 0;
        push_due  = 1'b0;
        ext_last  = '0;
        park_last = '0;
        clear_records();
        continue;
      end
      active = 1'b1;
      compare_outputs();
      take_accesses();
      step_models();
      cycle++;
    end
  endtask

  // Forgets what the records of pushes, pops and claims hold (cluster reset, or a test's new
  // measurement window).
  function void clear_records();
    push_stored.delete();
    push_cycle.delete();
    pop_src.delete();
    pop_low.delete();
    foreach (claims_valid[s]) begin
      claims_valid[s] = 0;
      claims_empty[s] = 0;
    end
    rel_open = 1'b0;
  endfunction

  // The barrier-release figures (cycles from the completing read's acceptance).
  function string release_figures();
    if (rel_count == 0) return "no barrier release with a parked sleeper measured";
    return $sformatf(
      {"%0d barrier releases: last park fall %0d..%0d cycles, last sleeper's first fetch ",
       "%0d..%0d (mean %0.1f) cycles after the completing read's acceptance"},
      rel_count,
      rel_park_min,
      rel_park_max,
      rel_fetch_min,
      rel_fetch_max,
      real'(rel_fetch_sum) / real'(rel_count)
    );
  endfunction

  function string stats();
    return $sformatf(
      {"unit monitor: %0d cycles compared; requests event %0d irq %0d wq %0d; ",
       "pushes %0d (%0d dropped); %0d errors"},
      irq_cycles_checked,
      requests[0],
      requests[1],
      requests[2],
      pushes,
      pushes_dropped,
      errors
    );
  endfunction
endclass
