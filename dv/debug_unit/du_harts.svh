// du_harts: the cores as the debug module sees them, one per slot, written from the debug module
// document (Halt, resume, step) and the core document's debug port: a halt request (a level)
// halts the hart a few cycles later; a resume request to a halted hart lets it run a few cycles
// later. The debug register port takes a request when ready (random) and answers it one to four
// cycles later, in order: GPRs 0x1000 - 0x101F (x0 reads 0 and ignores writes) and a few CSRs
// exist; any other register, or a hart that is not halted, answers err. The registers a write
// reaches are the hart's own (regs), which the view compares with its expectation. Checks the
// module's side: never a halt and a resume request together, none to a helper.
class du_harts #(
  int unsigned NumCores = 3
);
  localparam int unsigned NumCsrs = 4;
  localparam logic [15:0] Csrs[NumCsrs] = '{16'h0300, 16'h0341, 16'h07b0, 16'h07b1};

  virtual du_if #(NumCores)             vif;
  dl_common_tb_pkg::dl_tb_report        rpt;
  logic                          [31:0] regs       [NumCores][logic     [15:0]];
  int unsigned                          halt_wait  [NumCores];
  int unsigned                          resume_wait[NumCores];
  // accepted register requests per slot, each with the cycle its response is due
  dl_pkg::dl_dbg_reg_req_t              pending    [NumCores]      [$];
  longint                               due        [NumCores]      [$];
  int unsigned                          ready_pct;
  int unsigned                          accesses;
  int unsigned                          halts;
  int unsigned                          resumes;

  function new(virtual du_if #(NumCores) vif);
    this.vif  = vif;
    rpt       = new("harts");
    ready_pct = 60;
    accesses  = 0;
    halts     = 0;
    resumes   = 0;
    for (int unsigned h = 0; h < NumCores; h++) begin
      for (int unsigned r = 0; r < 32; r++) regs[h][16'h1000+r] = (r == 0) ? '0 : $urandom;
      foreach (Csrs[c]) regs[h][Csrs[c]] = $urandom;
      halt_wait[h]   = 0;
      resume_wait[h] = 0;
    end
  endfunction

  function bit exists(int unsigned h, logic [15:0] regno);
    return (h < NumCores) && regs[h].exists(regno);
  endfunction

  task run();
    forever begin
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        for (int unsigned h = 0; h < NumCores; h++) begin
          pending[h].delete();
          due[h].delete();
        end
        vif.halted        = '0;
        vif.dbg_req_ready = '0;
        vif.dbg_rsp_valid = '0;
        continue;
      end
      for (int unsigned h = 0; h < NumCores; h++) step(h);
    end
  endtask

  function void step(int unsigned h);
    // requests as the module drove them at the last rising edge
    if (vif.s_halt_req[h] && vif.s_resume_req[h]) begin
      rpt.error($sformatf("cycle %0d: halt and resume request together to slot %0d", vif.cycle, h));
    end
    if ((vif.s_halt_req[h] || vif.s_resume_req[h]) && vif.core_helper[h]) begin
      rpt.error($sformatf("cycle %0d: halt or resume request to helper %0d", vif.cycle, h));
    end
    if (vif.s_halt_req[h] && !vif.halted[h]) begin
      if (halt_wait[h] == 0) halt_wait[h] = $urandom_range(6, 1);
      else if (--halt_wait[h] == 0) begin
        vif.halted[h] = 1'b1;
        halts++;
      end
    end else begin
      halt_wait[h] = 0;
    end
    if (vif.s_resume_req[h] && vif.halted[h]) begin
      if (resume_wait[h] == 0) resume_wait[h] = $urandom_range(6, 1);
      else if (--resume_wait[h] == 0) begin
        vif.halted[h] = 1'b0;
        resumes++;
      end
    end else begin
      resume_wait[h] = 0;
    end
    // register port: the transfer of the last rising edge, then this cycle's ready and response
    if (vif.s_dbg_req_valid[h] && vif.dbg_req_ready[h]) begin
      pending[h].push_back(vif.s_dbg_req[h]);
      due[h].push_back(vif.cycle + longint'($urandom_range(3)));
      accesses++;
    end
    vif.dbg_req_ready[h] = dl_common_tb_pkg::dl_tb_chance(ready_pct);
    vif.dbg_rsp_valid[h] = 1'b0;
    vif.dbg_rsp[h]       = dl_pkg::dl_dbg_reg_rsp_t'($urandom);
    if ((pending[h].size() != 0) && (vif.cycle >= due[h][0])) begin
      dl_pkg::dl_dbg_reg_req_t r;
      r = pending[h].pop_front();
      void'(due[h].pop_front());
      vif.dbg_rsp_valid[h] = 1'b1;
      vif.dbg_rsp[h].err   = !vif.halted[h] || !exists(h, r.regno);
      if (!vif.dbg_rsp[h].err) begin
        if (r.write) begin
          if (r.regno != 16'h1000) regs[h][r.regno] = r.wdata;
        end else begin
          vif.dbg_rsp[h].rdata = regs[h][r.regno];
        end
      end
    end
  endfunction
endclass
