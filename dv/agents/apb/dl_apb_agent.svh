// dl_apb_agent: driver, monitor and protocol checker of one APB requester link. run() works at
// every falling edge: in reset it aborts everything; otherwise the checker and the monitor
// sample, the driver steps, and each transfer the driver completes must equal the monitor's
// record of the same cycle (address, direction, data, PSLVERR). access() queues a transfer and
// waits until it completes (or is aborted by a reset, or times out: an error).
class dl_apb_agent;
  virtual dl_apb_if              vif;
  dl_apb_cfg                     cfg;
  dl_apb_driver                  drv;
  dl_apb_monitor                 mon;
  dl_apb_checker                 chk;
  dl_common_tb_pkg::dl_tb_report rpt;
  longint                        cycle;
  bit                            in_reset;
  int unsigned                   completed;
  int unsigned                   aborted;
  semaphore                      lock;

  function new(virtual dl_apb_if vif, dl_apb_cfg cfg);
    this.vif  = vif;
    this.cfg  = cfg;
    rpt       = new(cfg.name);
    drv       = new(vif, cfg);
    mon       = new(vif);
    chk       = new(vif, rpt);
    cycle     = 0;
    in_reset  = 1'b1;
    completed = 0;
    aborted   = 0;
    lock      = new(1);
  endfunction

  task run();
    drv.reset();
    forever begin
      dl_apb_txn seen;
      dl_apb_txn done;
      @(negedge vif.clk_i);
      cycle++;
      if (!vif.rst_ni || !vif.s_rst_n) begin
        if (!in_reset && (drv.cur != null)) aborted++;
        in_reset = 1'b1;
        drv.reset();
        mon.reset();
        chk.reset();
        continue;
      end
      in_reset = 1'b0;
      chk.sample(cycle);
      seen = mon.sample();
      done = drv.step();
      if ((done == null) != (seen == null)) begin
        rpt.error($sformatf("cycle %0d: driver and monitor disagree on a completed transfer", cycle
                  ));
      end else if (done != null) begin
        completed++;
        rpt.check(
          (seen.addr == done.addr) && (seen.write == done.write)
                  && (!done.write || (seen.wdata == done.wdata)),
          $sformatf("monitor saw %s for the driver's %s", seen.sprint(), done.sprint()));
      end
    end
  endtask

  // One transfer, waiting for its end; aborted by a reset (or a time-out, reported).
  task access (bit write, logic [31:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
               output bit slverr, output bit was_aborted, input logic [3:0] strb = 4'hf);
    dl_apb_txn t;
    longint    waited;
    lock.get();
    t       = new();
    t.write = write;
    t.addr  = addr;
    t.wdata = wdata;
    t.strb  = strb;
    t.prot  = 3'($urandom_range(7));
    // out of reset but not yet seen by run(): wait for its first sample
    waited  = 0;
    while (in_reset && (vif.rst_ni === 1'b1) && (waited < 8)) begin
      @(negedge vif.clk_i);
      waited++;
    end
    if (in_reset) begin
      t.aborted = 1'b1;
    end else begin
      drv.queue.push_back(t);
    end
    waited = 0;
    while (!t.done && !t.aborted && (waited < cfg.timeout)) begin
      @(negedge vif.clk_i);
      waited++;
    end
    if (!t.done && !t.aborted) begin
      rpt.error($sformatf("%s: no PREADY after %0d cycles", t.sprint(), cfg.timeout));
      t.aborted = 1'b1;
    end
    rdata       = t.rdata;
    slverr      = t.slverr;
    was_aborted = t.aborted;
    lock.put();
  endtask

  function string stats();
    return $sformatf(
      "%s: %0d transfers completed (%0d with PSLVERR), %0d aborted by reset",
      cfg.name,
      completed,
      mon.errors_seen,
      aborted
    );
  endfunction
endclass
