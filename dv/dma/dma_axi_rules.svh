// dma_axi_rules: the fabric source rules of one DMA channel (DMA document, Ports of dl_dma),
// beyond the AXI rules the memory agent and dl_axi_master_checker check: full beat size and
// beat-aligned addresses; read IDs below DmaBursts, write ID 0; cache 4'b0010, prot and qos 0;
// r_ready and b_ready always high; no W beat before its AW is presented (W beats are sent only
// for sent AWs; the AW's valid may still wait for ready); reads within the read capacity: at
// most two bursts outstanding per read ID (2 x DmaBursts in all) and at most DmaBursts x 16
// beats requested and not yet answered; at most DmaBursts write bursts outstanding. Read after
// every falling edge from the interface's s_* copies of the last rising edge.
class dma_axi_rules;
  virtual dl_axi_if vif;
  dl_common_tb_pkg::dl_tb_report rpt;
  int unsigned ch;
  int unsigned beat_bytes;
  int unsigned bursts;
  longint      aw_beats;   // beats of the AWs presented (valid raised; it holds until ready)
  bit          aw_counted; // the AW presented now is counted
  longint      w_beats;
  int unsigned reads_open;
  int unsigned reads_open_id[16];
  longint      read_beats_open;  // beats of the outstanding reads not yet answered
  int unsigned writes_open;
  int unsigned max_reads_open;
  longint      max_read_beats_open;

  function new(virtual dl_axi_if vif, int unsigned ch, int unsigned beat_bytes,
               int unsigned bursts, dl_common_tb_pkg::dl_tb_report rpt);
    this.vif        = vif;
    this.ch         = ch;
    this.beat_bytes = beat_bytes;
    this.bursts     = bursts;
    this.rpt        = rpt;
  endfunction

  function void reset();
    aw_beats    = 0;
    aw_counted  = 1'b0;
    w_beats     = 0;
    reads_open  = 0;
    read_beats_open = 0;
    foreach (reads_open_id[i]) reads_open_id[i] = 0;
    writes_open = 0;
  endfunction

  function void sample();
    string who;
    who = $sformatf("channel %0d", ch);
    if (!vif.s_rst_n) begin
      reset();
      return;
    end
    rpt.check(vif.s_r_ready === 1'b1 && vif.s_b_ready === 1'b1,
              $sformatf("%s: r_ready %b b_ready %b", who, vif.s_r_ready, vif.s_b_ready));
    if (vif.s_ar_valid && vif.s_ar_ready) begin
      rpt.check((64'd1 << vif.s_ar_size) == 64'(beat_bytes) &&
                (vif.s_ar_addr % 64'(beat_bytes)) == 0,
                $sformatf("%s: AR addr %h size %0d, not full beats", who, vif.s_ar_addr,
                          vif.s_ar_size));
      rpt.check(vif.s_ar_id < bursts, $sformatf("%s: AR ID %0d", who, vif.s_ar_id));
      rpt.check(vif.s_ar_cache == 4'b0010 && vif.s_ar_prot == 0 && vif.s_ar_qos == 0,
                $sformatf("%s: AR cache %b prot %b qos %0d", who, vif.s_ar_cache, vif.s_ar_prot,
                          vif.s_ar_qos));
      reads_open++;
      read_beats_open += longint'(vif.s_ar_len) + 1;
      if (reads_open > max_reads_open) max_reads_open = reads_open;
      if (read_beats_open > max_read_beats_open) max_read_beats_open = read_beats_open;
      if (vif.s_ar_id < 16) begin
        reads_open_id[vif.s_ar_id]++;
        rpt.check(reads_open_id[vif.s_ar_id] <= 2,
                  $sformatf("%s: %0d read bursts outstanding on ID %0d", who,
                            reads_open_id[vif.s_ar_id], vif.s_ar_id));
      end
      rpt.check(reads_open <= 2 * bursts, $sformatf("%s: %0d read bursts outstanding", who,
                                                    reads_open));
      rpt.check(read_beats_open <= 16 * bursts,
                $sformatf("%s: %0d read beats outstanding, capacity %0d", who,
                          read_beats_open, 16 * bursts));
    end
    if (vif.s_aw_valid && !aw_counted) begin
      aw_beats += longint'(vif.s_aw_len) + 1;
      aw_counted = 1'b1;
    end
    if (vif.s_aw_valid && vif.s_aw_ready) begin
      aw_counted = 1'b0;
      rpt.check((64'd1 << vif.s_aw_size) == 64'(beat_bytes) &&
                (vif.s_aw_addr % 64'(beat_bytes)) == 0,
                $sformatf("%s: AW addr %h size %0d, not full beats", who, vif.s_aw_addr,
                          vif.s_aw_size));
      rpt.check(vif.s_aw_id == 0, $sformatf("%s: AW ID %0d", who, vif.s_aw_id));
      rpt.check(vif.s_aw_cache == 4'b0010 && vif.s_aw_prot == 0 && vif.s_aw_qos == 0,
                $sformatf("%s: AW cache %b prot %b qos %0d", who, vif.s_aw_cache, vif.s_aw_prot,
                          vif.s_aw_qos));
      writes_open++;
      rpt.check(writes_open <= bursts, $sformatf("%s: %0d write bursts outstanding", who,
                                                 writes_open));
    end
    if (vif.s_w_valid && vif.s_w_ready) begin
      w_beats++;
      rpt.check(w_beats <= aw_beats, $sformatf("%s: W beat %0d before its AW", who, w_beats));
    end
    if (vif.s_r_valid && vif.s_r_ready && (read_beats_open > 0)) read_beats_open--;
    if (vif.s_r_valid && vif.s_r_ready && vif.s_r_last && (reads_open > 0)) begin
      reads_open--;
      if ((vif.s_r_id < 16) && (reads_open_id[vif.s_r_id] > 0)) reads_open_id[vif.s_r_id]--;
    end
    if (vif.s_b_valid && vif.s_b_ready && (writes_open > 0)) writes_open--;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk_i);
      sample();
    end
  endtask
endclass
