// dl_apb_checker: the APB4 protocol rules, checked at every falling edge on the registered
// copies of the interface and counted in the agent's report (the same rules are concurrent
// assertions in dl_apb_if): PENABLE only with PSEL; a setup phase (PSEL, no PENABLE) is
// followed by the access phase; an access phase comes only after a setup phase or a waiting
// access phase; from setup until PREADY, PSEL and the payload stay stable; PREADY is known in
// the access phase and read data and PSLVERR are known when a read completes.
class dl_apb_checker;
  virtual dl_apb_if                     vif;
  dl_common_tb_pkg::dl_tb_report        rpt;
  bit                                   prev_sel;
  bit                                   prev_en;
  bit                                   prev_ready;
  logic                          [31:0] prev_addr;
  bit                                   prev_write;
  logic                          [31:0] prev_wdata;
  logic                          [ 3:0] prev_strb;
  logic                          [ 2:0] prev_prot;
  int unsigned                          sampled;

  function new(virtual dl_apb_if vif, dl_common_tb_pkg::dl_tb_report rpt);
    this.vif = vif;
    this.rpt = rpt;
    sampled  = 0;
    reset();
  endfunction

  function void reset();
    prev_sel   = 1'b0;
    prev_en    = 1'b0;
    prev_ready = 1'b0;
  endfunction

  function void sample (longint cycle);
    bit in_transfer;
    sampled++;
    if (vif.s_penable && !vif.s_psel) begin
      rpt.error($sformatf("cycle %0d: PENABLE without PSEL", cycle));
    end
    if (prev_sel && !prev_en && !(vif.s_psel && vif.s_penable)) begin
      rpt.error($sformatf("cycle %0d: setup phase not followed by the access phase", cycle));
    end
    if (vif.s_psel && vif.s_penable && !(prev_sel && !(prev_en && prev_ready))) begin
      rpt.error($sformatf("cycle %0d: access phase without its setup phase", cycle));
    end
    // in a transfer that has not completed, the next cycle keeps PSEL and the payload
    in_transfer = prev_sel && !(prev_en && prev_ready);
    if (in_transfer) begin
      if (!vif.s_psel || (vif.s_paddr !== prev_addr) || (vif.s_pwrite !== prev_write)
          || (vif.s_pstrb !== prev_strb) || (vif.s_pprot !== prev_prot)
          || (prev_write && (vif.s_pwdata !== prev_wdata))) begin
        rpt.error($sformatf("cycle %0d: PSEL or payload changed before PREADY", cycle));
      end
    end
    if (vif.s_psel && vif.s_penable && $isunknown(vif.s_pready)) begin
      rpt.error($sformatf("cycle %0d: PREADY unknown in the access phase", cycle));
    end
    if (vif.s_psel && vif.s_penable && (vif.s_pready === 1'b1) && !vif.s_pwrite && $isunknown(
        {vif.s_prdata, vif.s_pslverr}
      )) begin
      rpt.error($sformatf("cycle %0d: read data or PSLVERR unknown", cycle));
    end
    prev_sel   = vif.s_psel;
    prev_en    = vif.s_penable;
    prev_ready = vif.s_pready === 1'b1;
    prev_addr  = vif.s_paddr;
    prev_write = vif.s_pwrite;
    prev_wdata = vif.s_pwdata;
    prev_strb  = vif.s_pstrb;
    prev_prot  = vif.s_pprot;
  endfunction
endclass
