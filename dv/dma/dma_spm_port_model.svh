// dma_spm_port_model: the scratchpad as the DMA word ports see it. Each cycle, after the falling
// edge, it takes the grants of the last rising edge, performs them on its word array (a word
// store with byte enables; a read returns the word) and drives their responses, valid exactly
// one cycle after the grant; it then chooses at random which ports it will grant at the next
// edge (gnt_pct per port per cycle: random grant delays). Words in an error range answer err
// and are not written. Checks the requester's side (DMA document, Scratchpad port rules): no
// AMO, no cancel, byte enables of a write not zero, reads with every byte enable, word port p
// carries word p of a beat, the class of the channel that owns the word (owner); random grant
// delays and long stalls of single ports;
// the scratchpad takes the offset from the address's low bits (addr[SpmAddrBits-1:0]).
class dma_spm_port_model;
  virtual dma_spm_if vif;
  dl_common_tb_pkg::dl_tb_report rpt;
  int unsigned ports;
  int unsigned words;
  logic [31:0] mem[];
  int unsigned gnt_pct = 100;
  // the class every word of a channel carries: owner[word] is the channel whose descriptor
  // owns the word now (-1: not known), ch_class the classes of the channels
  int          owner[];
  logic [1:0]  ch_class[];
  longint      class_checks;
  longint      owner_writes[4];  // write words granted per owning channel
  longint      owner_reads[4];   // read words granted per owning channel
  // long stalls: per cycle and port, the chance in ppm that the port grants nothing for 1 to
  // stall_max cycles (a bank busy with other requesters)
  int unsigned stall_ppm = 0;
  int unsigned stall_max = 300;
  int unsigned stall_left[];
  // error ranges of word indices [lo, hi), on reads and on writes
  typedef struct {
    int unsigned lo;
    int unsigned hi;
    bit          on_read;
    bit          on_write;
  } err_range_t;
  err_range_t  errs[$];
  // statistics
  longint      reads;
  longint      writes;
  longint      err_rsps;
  longint      write_words;
  longint      first_write;
  longint      last_write;

  function new(virtual dma_spm_if vif, int unsigned ports, int unsigned spm_bytes,
               dl_common_tb_pkg::dl_tb_report rpt);
    this.vif   = vif;
    this.ports = ports;
    this.words = spm_bytes / 4;
    this.rpt   = rpt;
    mem        = new[words];
    foreach (mem[i]) mem[i] = $urandom;
    owner      = new[words];
    foreach (owner[i]) owner[i] = -1;
    stall_left = new[ports];
    first_write = -1;
    idle();
  endfunction

  function void idle();
    vif.gnt_allow = '0;
    vif.rsp_valid = '0;
    vif.rsp       = '0;
  endfunction

  function void add_error(int unsigned lo_word, int unsigned hi_word, bit on_read, bit on_write);
    err_range_t e;
    e.lo       = lo_word;
    e.hi       = hi_word;
    e.on_read  = on_read;
    e.on_write = on_write;
    errs.push_back(e);
  endfunction

  function bit is_err(int unsigned word, bit we);
    foreach (errs[i]) begin
      if ((word >= errs[i].lo) && (word < errs[i].hi) && (we ? errs[i].on_write : errs[i].on_read))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // One cycle: cycle counts the last rising edge.
  function void step(longint cycle);
    logic [MaxSpmPorts-1:0] allow;
    vif.rsp_valid = '0;
    for (int unsigned p = 0; p < ports; p++) begin
      dl_pkg::dl_spm_rsp_t r;
      r = dl_pkg::dl_spm_rsp_t'({$urandom, $urandom});
      r.err = 1'b0;
      if (vif.s_rst_n && vif.s_gnt[p]) begin
        dl_pkg::dl_data_req_t q;
        int unsigned          w;
        q = vif.s_req[p].req;
        w = (q.addr >> 2) % words;
        rpt.check((w % ports) == p, $sformatf("port %0d: word %0d of a beat (address %h)", p,
                                              w % ports, q.addr));
        if (owner[w % words] >= 0) begin
          class_checks++;
          rpt.check(vif.s_req[p].qos_class == ch_class[owner[w % words]],
                    $sformatf("port %0d: %s of word %0d with class %0d, channel %0d has class %0d",
                              p, q.we ? "write" : "read", w % words, vif.s_req[p].qos_class,
                              owner[w % words], ch_class[owner[w % words]]));
        end
        rpt.check(q.amo == dl_pkg::AmoNone, $sformatf("port %0d: AMO %0d on a DMA port", p,
                                                       q.amo));
        rpt.check(!vif.s_cancel[p], $sformatf("port %0d: cancel on a DMA port", p));
        w = w % words;
        if (q.we) begin
          rpt.check(q.be != 0, $sformatf("port %0d: write with no byte enable at %h", p, q.addr));
          writes++;
          if (is_err(w, 1'b1)) begin
            r.err = 1'b1;
            err_rsps++;
          end else begin
            for (int unsigned b = 0; b < 4; b++) begin
              if (q.be[b]) mem[w][8*b+:8] = q.wdata[8*b+:8];
            end
          end
          write_words++;
          if (owner[w] >= 0) owner_writes[owner[w]]++;
          if (first_write < 0) first_write = cycle;
          last_write = cycle;
        end else begin
          rpt.check(q.be == 4'hF, $sformatf("port %0d: read with byte enables %b", p, q.be));
          reads++;
          if (owner[w] >= 0) owner_reads[owner[w]]++;
          if (is_err(w, 1'b0)) begin
            r.err = 1'b1;
            err_rsps++;
          end else begin
            r.rdata = mem[w];
          end
        end
        vif.rsp_valid[p] = 1'b1;
      end
      vif.rsp[p] = r;
    end
    allow = '0;
    for (int unsigned p = 0; p < ports; p++) begin
      if ((stall_left[p] == 0) && (stall_ppm > 0) && ($urandom_range(999_999) < stall_ppm)) begin
        stall_left[p] = $urandom_range(stall_max, 1);
      end
      if (stall_left[p] > 0) begin
        stall_left[p]--;
        allow[p] = 1'b0;
      end else begin
        allow[p] = $urandom_range(99) < gnt_pct;
      end
    end
    vif.gnt_allow = allow;
  endfunction

  task run();
    longint cycle;
    cycle = 0;
    forever begin
      @(negedge vif.clk_i);
      cycle++;
      if (!vif.rst_ni) begin
        idle();
      end else begin
        step(cycle - 1);
      end
    end
  endtask
endclass
