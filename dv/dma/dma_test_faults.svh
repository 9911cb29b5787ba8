// dma_test_faults: random traffic with faults. "errors": read and write errors (SLVERR and
// DECERR on the fabric, err on the scratchpad ports) injected into a part of the descriptors,
// and illegal rows (row 0 outside a region, or a later row of a 2D side stepping out of it);
// each must end with the status the model predicts and the others must complete. "abort":
// aborts of busy channels at random points under traffic; each descriptor pending at an abort
// ends OK or ABORTED, and once one ends ABORTED so do the later ones of that abort. "reset":
// resets under traffic; after each the channels are at their reset values, are set up again
// and the traffic goes on. "chaos": all of them at once under backpressure and port stalls.
class dma_test_faults extends dma_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure(dma_cfg cfg);
    case (name)
      "errors": begin
        cfg.pct_rd_err = 8;
        cfg.pct_wr_err = 8;
        cfg.pct_region = 8;
      end
      "abort": begin
        cfg.abort_ppm = 2000;
      end
      "reset": begin
        cfg.reset_ppm = 300;
      end
      "chaos": begin
        cfg.pct_rd_err    = 4;
        cfg.pct_wr_err    = 4;
        cfg.pct_region    = 4;
        cfg.abort_ppm     = 800;
        cfg.reset_ppm     = 60;
        cfg.ready_pct     = 60;
        cfg.gap_pct       = 25;
        cfg.lat_max       = 80;
        cfg.spm_gnt_pct   = 50;
        cfg.spm_stall_ppm = 1000;
        cfg.irq_en_pct    = 50;
      end
      default: ;
    endcase
  endfunction

  virtual function void check(dma_env env);
    super.check(env);
    case (name)
      "errors": begin
        env.rpt.check(env.errs_injected > 0, "no error injected");
        env.rpt.check(env.status_count[2] > 0, "no read error status");
        env.rpt.check(env.status_count[3] > 0, "no write error status");
        env.rpt.check(env.status_count[1] > 0, "no OK status");
        env.rpt.check(env.regions > 0, "no REGION entry (illegal row)");
      end
      "abort": begin
        env.rpt.check(env.aborts > 0, "no abort");
        env.rpt.check(env.status_count[4] > 0, "no ABORTED status");
        env.rpt.check(env.status_count[1] > 0, "no OK status");
      end
      "reset": begin
        env.rpt.check(env.resets > 0, "no reset under traffic");
        env.rpt.check(env.status_count[1] > 0, "no OK status");
      end
      "chaos": begin
        env.rpt.check(env.resets > 0 && env.aborts > 0 && env.errs_injected > 0,
                      "not every disturbance happened");
        for (int s = 1; s <= 4; s++) begin
          env.rpt.check(env.status_count[s] > 0, $sformatf("no status %0d", s));
        end
      end
      default: ;
    endcase
  endfunction
endclass
