// dl_apb_driver: the requester side of one APB link. Works at the falling edge of the clock on
// the registered copies of the interface (what the completer sampled at the last rising edge):
// IDLE -> SETUP (PSEL, payload) -> ACCESS (PENABLE) until PREADY was sampled high, then the
// next transfer's setup at once or an idle gap. A random idle gap precedes each transfer. A
// reset returns every output to idle and aborts the transfer in flight.
class dl_apb_driver;
  typedef enum {
    StIdle,
    StGap,
    StSetup,
    StAccess
  } state_e;

  virtual dl_apb_if vif;
  dl_apb_cfg        cfg;
  dl_apb_txn        queue [$];
  dl_apb_txn        cur;
  state_e           state;
  int unsigned      gap;
  longint           cycle;

  function new(virtual dl_apb_if vif, dl_apb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    state    = StIdle;
    cycle    = 0;
  endfunction

  function void idle_outputs();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.paddr   = '0;
    vif.pwrite  = 1'b0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  function void reset();
    foreach (queue[i]) queue[i].aborted = 1'b1;
    queue.delete();
    if (cur != null) cur.aborted = 1'b1;
    cur   = null;
    state = StIdle;
    idle_outputs();
  endfunction

  function void drive_setup();
    vif.psel        = 1'b1;
    vif.penable     = 1'b0;
    vif.paddr       = cur.addr;
    vif.pwrite      = cur.write;
    vif.pwdata      = cur.write ? cur.wdata : 32'($urandom);
    vif.pstrb       = cur.write ? cur.strb : 4'h0;
    vif.pprot       = cur.prot;
    cur.start_cycle = cycle;
    state           = StSetup;
  endfunction

  // Takes the next queued transfer: through a random gap, or straight into its setup phase.
  function void next();
    if (queue.size() == 0) begin
      idle_outputs();
      state = StIdle;
      return;
    end
    cur = queue.pop_front();
    gap = ($urandom_range(99) < cfg.idle_pct) ? $urandom_range(cfg.idle_max, 1) : 0;
    if (gap == 0) begin
      drive_setup();
    end else begin
      idle_outputs();
      state = StGap;
    end
  endfunction

  // One falling edge: returns the transfer that completed at the last rising edge, if any.
  function dl_apb_txn step();
    dl_apb_txn finished;
    finished = null;
    cycle++;
    case (state)
      StIdle:  next();
      StGap: begin
        gap--;
        if (gap == 0) drive_setup();
      end
      StSetup: begin
        vif.penable = 1'b1;
        state       = StAccess;
      end
      StAccess: begin
        if (vif.s_psel && vif.s_penable && vif.s_pready) begin
          cur.rdata     = vif.s_prdata;
          cur.slverr    = vif.s_pslverr;
          cur.end_cycle = cycle;
          cur.done      = 1'b1;
          finished      = cur;
          cur           = null;
          next();
        end else begin
          cur.wait_states++;
        end
      end
      default: ;
    endcase
    return finished;
  endfunction
endclass
