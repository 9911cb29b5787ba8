// slv_scoreboard: expected behaviour of the slave port, from the fabric slave port document. At
// each address handshake it predicts, in order per direction, every lane access (address, byte
// enables, data, class), every register access (page, offset, byte enables, data) and every
// work-queue push (queue, descriptor), the B response or each R beat's response and data, and
// applies writes to its memory image. The lane, register and push models report each access
// they see and are checked against the prediction (a push the push model drops makes its
// burst's B SLVERR); each
// completed burst is checked against its expected responses. A port reset makes the bytes of
// lost writes unknown until resync() reads them back from the models.
typedef class slv_lane_model;
typedef class slv_reg_model;

class slv_scoreboard extends dl_axi_master_pkg::dl_axi_master_listener;
  typedef dl_axi_master_pkg::dl_axi_master_txn txn_t;

  slv_cfg          tcfg;
  slv_ref          rf;
  dl_common_tb_pkg::dl_tb_report rpt;
  logic [15:0][1:0] axqos_map;
  bit              init_known;      // never-written scratchpad bytes hold slv_ref::init_byte

  logic [7:0]      exp_mem[int unsigned];   // window offset -> byte
  bit              dirty[int unsigned];
  slv_lane_exp_t   lane_wr_q[2][$];
  slv_lane_exp_t   lane_rd_q[2][$];
  slv_reg_exp_t    reg_wr_q[$];
  slv_reg_exp_t    reg_rd_q[$];
  slv_push_exp_t   push_q[$];
  logic [1:0]      exp_bresp[int unsigned];
  logic [1:0]      exp_rresp[int unsigned][$];
  logic [63:0]     exp_rdata[int unsigned][$];
  logic [7:0]      exp_rchk[int unsigned][$];   // bytes of the beat that are compared
  slv_ref::kind_e  kind_of[int unsigned];
  // statistics: bursts per kind and direction, beats checked
  int unsigned     n_kind[2][5];
  int unsigned     n_beats_checked;
  int unsigned     n_bytes_unknown;

  function new(slv_cfg tcfg, slv_ref rf);
    this.tcfg  = tcfg;
    this.rf    = rf;
    rpt        = new("scoreboard");
    init_known = 1'b1;
  endfunction

  function bit exp_byte(int unsigned off, output logic [7:0] value);
    if (exp_mem.exists(off)) begin
      value = exp_mem[off];
      return 1'b1;
    end
    value = slv_ref::init_byte(off);
    // the register model always starts from init_byte; the lanes only with the lane model
    return init_known || (off >= dl_pkg::dl_spm_bytes(tcfg.cfg));
  endfunction

  // Predictions of one burst at its address handshake.
  virtual function void addr_accepted(txn_t t);
    slv_ref::kind_e k;
    logic [63:0]    a;
    logic [7:0]     m;
    logic [3:0]     lm;
    int unsigned    base;
    int unsigned    off;
    bit             err;
    bit             known;
    logic [7:0]     b;
    logic [63:0]    data;
    logic [7:0]     chk;
    logic [1:0]     resp;
    slv_lane_exp_t  le;
    slv_reg_exp_t   re;
    k = rf.kind(t);
    kind_of[t.serial] = k;
    n_kind[t.is_write][k]++;
    err = 1'b0;
    for (int unsigned i = 0; i < t.beats(); i++) begin
      a    = t.beat_addr(i);
      // a push beat: one descriptor if all eight bytes are written, else an error of the burst
      if ((k == slv_ref::KindPush) && t.is_write) begin
        slv_push_exp_t pe;
        if (slv_ref::beat_mask(t, i) == 8'hFF) begin
          pe.queue_idx = 3'(slv_ref::window_off(a) >> 9);
          pe.data      = t.wdata[i][63:0];
          pe.serial    = t.serial;
          push_q.push_back(pe);
        end else begin
          err = 1'b1;
        end
      end
      m    = ((k == slv_ref::KindSpm) || (k == slv_ref::KindReg)) ? slv_ref::beat_mask(t, i) : '0;
      base = slv_ref::window_off(a) & ~32'h7;
      data = '0;
      chk  = 8'hFF;
      resp = 2'b00;
      for (int unsigned l = 0; l < 2; l++) begin
        lm = m[4*l+:4];
        if (lm == 0) begin
          continue;
        end
        off = base + 4 * l;
        if (k == slv_ref::KindSpm) begin
          le.addr   = dl_pkg::SpmBase + off;
          le.we     = t.is_write;
          le.be     = lm;
          le.wdata  = t.is_write ? t.wdata[i][32*l+:32] : '0;
          le.cls    = axqos_map[t.qos];
          le.serial = t.serial;
          le.beat   = i;
          if (t.is_write) lane_wr_q[l].push_back(le);
          else lane_rd_q[l].push_back(le);
        end else begin
          re.page   = 8'(off >> 12);
          re.offset = 12'(off);
          re.we     = t.is_write;
          re.be     = lm;
          re.wdata  = t.is_write ? t.wdata[i][32*l+:32] : '0;
          re.serial = t.serial;
          if (t.is_write) reg_wr_q.push_back(re);
          else reg_rd_q.push_back(re);
          if (slv_ref::reg_err(re.offset)) begin
            err  = 1'b1;
            resp = 2'b10;
            continue;  // the register model does not write an erroring offset
          end
        end
        for (int unsigned j = 0; j < 4; j++) begin
          if (t.is_write) begin
            if (lm[j]) exp_mem[off+j] = t.wdata[i][32*l+8*j+:8];
          end else begin
            known = exp_byte(off + j, b);
            data[32*l+8*j+:8] = b;
            if (!known) begin
              chk[4*l+j] = 1'b0;
            end
          end
        end
      end
      if (!t.is_write) begin
        case (k)
          slv_ref::KindDecErr: resp = 2'b11;
          slv_ref::KindSlvErr: resp = 2'b10;
          default: ;
        endcase
        if ((k == slv_ref::KindReg) && (resp != 2'b00)) begin
          chk = '0;  // data of an erroring register beat are not specified
        end
        exp_rresp[t.serial].push_back(resp);
        exp_rdata[t.serial].push_back(data);
        exp_rchk[t.serial].push_back(chk);
      end
    end
    if (t.is_write) begin
      case (k)
        slv_ref::KindDecErr: exp_bresp[t.serial] = 2'b11;
        slv_ref::KindSlvErr: exp_bresp[t.serial] = 2'b10;
        slv_ref::KindReg:    exp_bresp[t.serial] = err ? 2'b10 : 2'b00;
        slv_ref::KindPush:   exp_bresp[t.serial] = err ? 2'b10 : 2'b00;
        default:             exp_bresp[t.serial] = 2'b00;
      endcase
    end
  endfunction

  virtual function void completed(txn_t t);
    string what;
    what = {t.sprint(), " (", slv_ref::kind_name(kind_of[t.serial]), ")"};
    if (t.is_write) begin
      rpt.check(t.bresp == exp_bresp[t.serial],
                $sformatf("%s: BRESP %0d, expected %0d", what, t.bresp, exp_bresp[t.serial]));
      exp_bresp.delete(t.serial);
    end else begin
      for (int unsigned i = 0; i < t.beats(); i++) begin
        logic [63:0] got;
        logic [63:0] exp;
        logic [7:0]  chk;
        got = t.rdata[i][63:0];
        exp = exp_rdata[t.serial][i];
        chk = exp_rchk[t.serial][i];
        rpt.check(t.rresp[i] == exp_rresp[t.serial][i],
                  $sformatf("%s beat %0d: RRESP %0d, expected %0d", what, i, t.rresp[i],
                            exp_rresp[t.serial][i]));
        for (int unsigned j = 0; j < 8; j++) begin
          if (chk[j] && (got[8*j+:8] !== exp[8*j+:8])) begin
            rpt.error($sformatf("%s beat %0d (addr %h): RDATA %h, expected %h (bytes %b)", what,
                                i, t.beat_addr(i), got, exp, chk));
            break;
          end
        end
        n_beats_checked++;
      end
      exp_rresp.delete(t.serial);
      exp_rdata.delete(t.serial);
      exp_rchk.delete(t.serial);
    end
    kind_of.delete(t.serial);
  endfunction

  // A burst lost in a port reset: the bytes a write may have reached become unknown.
  virtual function void aborted(txn_t t);
    slv_ref::kind_e k;
    logic [7:0]     m;
    int unsigned    base;
    if (!t.addr_done) begin
      return;
    end
    k = kind_of.exists(t.serial) ? kind_of[t.serial] : rf.kind(t);
    if (t.is_write && ((k == slv_ref::KindSpm) || (k == slv_ref::KindReg))) begin
      for (int unsigned i = 0; i < t.beats(); i++) begin
        m    = slv_ref::beat_mask(t, i);
        base = slv_ref::window_off(t.beat_addr(i)) & ~32'h7;
        for (int unsigned j = 0; j < 8; j++) begin
          if (m[j]) dirty[base+j] = 1'b1;
        end
      end
    end
    exp_bresp.delete(t.serial);
    exp_rresp.delete(t.serial);
    exp_rdata.delete(t.serial);
    exp_rchk.delete(t.serial);
    kind_of.delete(t.serial);
  endfunction

  // Port reset: no access predicted before it may still happen.
  function void port_reset();
    for (int l = 0; l < 2; l++) begin
      lane_wr_q[l].delete();
      lane_rd_q[l].delete();
    end
    reg_wr_q.delete();
    reg_rd_q.delete();
    push_q.delete();
  endfunction

  function void resync(slv_lane_model lane, slv_reg_model regm);
    foreach (dirty[off]) begin
      if (off >= dl_pkg::dl_spm_bytes(tcfg.cfg)) begin
        exp_mem[off] = regm.peek_byte(off);
      end else if (!init_known) begin
        exp_mem.delete(off);
      end else begin
        exp_mem[off] = lane.peek_byte(off);
      end
    end
    dirty.delete();
  endfunction

  // One lane access seen at its grant.
  function void lane_access(int unsigned l, dl_pkg::dl_spm_req_t req);
    slv_lane_exp_t e;
    string         got;
    got = $sformatf("lane %0d access addr %h we %0d be %b wdata %h amo %0d class %0d", l,
                    req.req.addr, req.req.we, req.req.be, req.req.wdata, req.req.amo,
                    req.qos_class);
    if (req.req.we ? (lane_wr_q[l].size() == 0) : (lane_rd_q[l].size() == 0)) begin
      rpt.error({"unexpected ", got});
      return;
    end
    e = req.req.we ? lane_wr_q[l].pop_front() : lane_rd_q[l].pop_front();
    rpt.check((req.req.addr == e.addr) && (req.req.be == e.be) && (req.req.amo == dl_pkg::AmoNone)
              && (!e.we || (req.req.wdata == e.wdata)) && (req.qos_class == e.cls),
              $sformatf("%s; expected addr %h be %b wdata %h class %0d (burst #%0d beat %0d)",
                        got, e.addr, e.be, e.wdata, e.cls, e.serial, e.beat));
  endfunction

  // One register access seen at its request handshake.
  function void reg_access(dl_pkg::dl_reg_req_t req, logic [7:0] page);
    slv_reg_exp_t e;
    string        got;
    got = $sformatf("register access page %h offset %h we %0d be %b wdata %h src %0d try %0d",
                    page, req.offset, req.we, req.be, req.wdata, req.src, req.try_only);
    if (req.we ? (reg_wr_q.size() == 0) : (reg_rd_q.size() == 0)) begin
      rpt.error({"unexpected ", got});
      return;
    end
    e = req.we ? reg_wr_q.pop_front() : reg_rd_q.pop_front();
    rpt.check((page == e.page) && (req.offset == e.offset) && (req.be == e.be) &&
              (!e.we || (req.wdata == e.wdata)) && (int'(req.src) == int'(tcfg.cfg.NumCores)) &&
              req.try_only,
              $sformatf("%s; expected page %h offset %h be %b wdata %h src %0d try 1 (#%0d)",
                        got, e.page, e.offset, e.be, e.wdata, tcfg.cfg.NumCores, e.serial));
  endfunction

  // One push seen at its handshake; err: the push model drops it (the burst's B is SLVERR).
  function void push_seen(dl_pkg::dl_wq_push_t push, bit err);
    slv_push_exp_t e;
    string         got;
    got = $sformatf("push queue %0d data %h", push.queue_idx, push.data);
    if (push_q.size() == 0) begin
      rpt.error({"unexpected ", got});
      return;
    end
    e = push_q.pop_front();
    rpt.check((push.queue_idx == e.queue_idx) && (push.data == e.data),
              $sformatf("%s; expected queue %0d data %h (#%0d)", got, e.queue_idx, e.data,
                        e.serial));
    if (err && exp_bresp.exists(e.serial)) begin
      exp_bresp[e.serial] = 2'b10;
    end
  endfunction

  // End of test: nothing predicted is left, and the models hold the expected image (the lane
  // model's only when compare_models; with dl_spm the test reads the image back).
  function void final_check(slv_lane_model lane, slv_reg_model regm, bit compare_models);
    int unsigned mism;
    for (int l = 0; l < 2; l++) begin
      rpt.check(lane_wr_q[l].size() == 0, $sformatf("lane %0d: %0d predicted writes not seen",
                                                    l, lane_wr_q[l].size()));
      rpt.check(lane_rd_q[l].size() == 0, $sformatf("lane %0d: %0d predicted reads not seen",
                                                    l, lane_rd_q[l].size()));
    end
    rpt.check(reg_wr_q.size() == 0, $sformatf("%0d predicted register writes not seen",
                                              reg_wr_q.size()));
    rpt.check(reg_rd_q.size() == 0, $sformatf("%0d predicted register reads not seen",
                                              reg_rd_q.size()));
    rpt.check(push_q.size() == 0, $sformatf("%0d predicted pushes not seen", push_q.size()));
    rpt.check(kind_of.size() == 0, $sformatf("%0d bursts never completed", kind_of.size()));
    begin
      mism = 0;
      foreach (exp_mem[off]) begin
        logic [7:0] got;
        if ((off < dl_pkg::dl_spm_bytes(tcfg.cfg)) && !compare_models) begin
          continue;  // dl_spm's image is read back through the port instead
        end
        got = (off < dl_pkg::dl_spm_bytes(tcfg.cfg)) ? lane.peek_byte(off) : regm.peek_byte(off);
        if (got !== exp_mem[off]) begin
          if (mism < 5) begin
            rpt.error($sformatf("memory image at offset %h: %h, expected %h", off, got,
                                exp_mem[off]));
          end
          mism++;
        end
      end
      rpt.check(mism == 0, $sformatf("memory image: %0d bytes differ of %0d", mism,
                                     exp_mem.size()));
      $display("scoreboard: memory image of %0d bytes compared", exp_mem.size());
    end
  endfunction

  function void summary();
    $display("scoreboard: writes spm %0d reg %0d push %0d decerr %0d slverr %0d; %s %s",
             n_kind[1][0], n_kind[1][1], n_kind[1][4], n_kind[1][2], n_kind[1][3],
             $sformatf("reads spm %0d reg %0d", n_kind[0][0], n_kind[0][1]),
             $sformatf("decerr %0d slverr %0d; %0d read beats checked", n_kind[0][2],
                       n_kind[0][3], n_beats_checked));
  endfunction
endclass
