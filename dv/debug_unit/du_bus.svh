// du_bus: the three targets of the debug module's bus master, written from the debug module
// document (Abstract commands, the region table) and the unit interfaces (scratchpad port:
// valid/gnt, the response exactly one cycle after the grant; register bus: valid/ready, the
// response some cycles later; fabric word source: valid/gnt, the response some cycles later).
// One byte memory holds all three, by the debugger's address: the scratchpad port by the offset
// inside the scratchpad (the port's low address bits), the register bus as the peripheral page
// and offset, the fabric by its address. Error answers: register pages from ErrPage on, fabric
// addresses from ErrFabric on. Checks: at most one access of the bus master outstanding, the
// byte enables of a sub-word access.
class du_bus;
  localparam logic [7:0] ErrPage = 8'h0c;
  localparam logic [31:0] ErrFabric = 32'hf000_0000;

  virtual du_if                                           vif;
  dl_common_tb_pkg::dl_tb_report                          rpt;
  logic                          [                   7:0] mem[logic        [31:0]];
  int unsigned                                            spm_bytes;
  int unsigned                                            gnt_pct;
  bit                                                     outstanding;
  longint                                                 other_due;
  bit                                                     reg_answer;
  bit                                                     fab_answer;
  dl_pkg::dl_data_rsp_t                                   other_rsp;
  // the register bus answers with the requester of the request
  logic                          [dl_pkg::RegSrcBits-1:0] reg_src;
  int unsigned                                            accesses    [3];

  function new(virtual du_if vif, int unsigned spm_bytes);
    this.vif       = vif;
    this.spm_bytes = spm_bytes;
    rpt            = new("bus");
    gnt_pct        = 50;
    outstanding    = 1'b0;
    reg_answer     = 1'b0;
    fab_answer     = 1'b0;
    foreach (accesses[i]) accesses[i] = 0;
  endfunction

  // the memory's initial content: a fixed function of the address
  function logic [7:0] byte_at(logic [31:0] addr);
    if (!mem.exists(addr)) mem[addr] = du_init_byte(addr);
    return mem[addr];
  endfunction

  function logic [31:0] word_at(logic [31:0] waddr);
    return {byte_at(waddr + 3), byte_at(waddr + 2), byte_at(waddr + 1), byte_at(waddr)};
  endfunction

  // One word access by debugger address: byte enables select the bytes written.
  function dl_pkg::dl_data_rsp_t access (logic [31:0] addr, bit we, logic [3:0] be,
                                         logic [31:0] wdata, bit err);
    dl_pkg::dl_data_rsp_t rsp;
    logic [31:0] waddr;
    waddr     = {addr[31:2], 2'b00};
    rsp.err   = err;
    rsp.rdata = err ? 32'($urandom) : word_at(waddr);
    if (!err && we) begin
      for (int unsigned b = 0; b < 4; b++) begin
        if (be[b]) mem[waddr+b] = wdata[8*b+:8];
      end
    end
    if (be == 4'b0000) rpt.error($sformatf("access at %h without byte enables", addr));
    return rsp;
  endfunction

  function void begin_access(int unsigned path);
    rpt.check(!outstanding, "a second bus-master access while one is outstanding");
    outstanding = 1'b1;
    accesses[path]++;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        outstanding       = 1'b0;
        reg_answer        = 1'b0;
        fab_answer        = 1'b0;
        vif.spm_gnt       = 1'b0;
        vif.spm_rsp_valid = 1'b0;
        vif.reg_req_ready = 1'b0;
        vif.reg_rsp_valid = 1'b0;
        vif.fab_gnt       = 1'b0;
        vif.fab_rsp_valid = 1'b0;
        continue;
      end
      step();
    end
  endtask

  function void step();
    // responses of the last cycle are over
    vif.spm_rsp_valid = 1'b0;
    vif.reg_rsp_valid = 1'b0;
    vif.fab_rsp_valid = 1'b0;
    // scratchpad: a grant at the last rising edge answers in this cycle
    if (vif.s_spm_req_valid && vif.spm_gnt) begin
      dl_pkg::dl_data_req_t r;
      r = vif.s_spm_req.req;
      begin_access(0);
      vif.spm_rsp =
        access (dl_pkg::SpmBase + (r.addr & (spm_bytes - 1)), r.we, r.be, r.wdata, 1'b0);
      vif.spm_rsp_valid = 1'b1;
      outstanding = 1'b0;
    end
    vif.spm_gnt = dl_common_tb_pkg::dl_tb_chance(gnt_pct);
    // register bus and fabric: the answer when due
    if ((reg_answer || fab_answer) && (vif.cycle >= other_due)) begin
      if (reg_answer) begin
        vif.reg_rsp_valid = 1'b1;
        vif.reg_rsp       = '{rdata: other_rsp.rdata, err: other_rsp.err, src: reg_src};
      end else begin
        vif.fab_rsp_valid = 1'b1;
        vif.fab_rsp       = other_rsp;
      end
      reg_answer  = 1'b0;
      fab_answer  = 1'b0;
      outstanding = 1'b0;
    end
    if (vif.s_reg_req_valid && vif.reg_req_ready) begin
      dl_pkg::dl_reg_req_t r;
      r = vif.s_reg_req;
      begin_access(1);
      reg_src = r.src;
      other_rsp = access (
        dl_pkg::PeriphBase + {vif.s_reg_req_page, r.offset},
        r.we,
        r.be,
        r.wdata,
        vif.s_reg_req_page >= ErrPage
      );
      reg_answer = 1'b1;
      other_due = vif.cycle + longint'($urandom_range(4, 1));
    end
    vif.reg_req_ready = dl_common_tb_pkg::dl_tb_chance(gnt_pct);
    if (vif.s_fab_req_valid && vif.fab_gnt) begin
      dl_pkg::dl_data_req_t r;
      r = vif.s_fab_req;
      begin_access(2);
      other_rsp  = access (r.addr, r.we, r.be, r.wdata, r.addr >= ErrFabric);
      fab_answer = 1'b1;
      other_due  = vif.cycle + longint'($urandom_range(6, 1));
    end
    vif.fab_gnt = dl_common_tb_pkg::dl_tb_chance(gnt_pct);
  endfunction
endclass
