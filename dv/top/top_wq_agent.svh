// top_wq_agent: the descriptor agent. It makes descriptors in the layout of top_wq.c (low word
// [31:29] queue, [28:0] serial; high word [31:24] tag 0x5A work or 0xE7 terminate, [23:16] the
// queue's affinity mask, [15:0] the serial's low half) and pushes them through the host's AXI
// master agent as INCR write bursts to the push page (slave offset 0x21_0000, 512 bytes per
// queue; a burst may run from one queue's window into the next, never past the page's 4 KiB).
// Options per burst: a beat with incomplete strobes (no push, SLVERR), the burst's size. The
// burst's B is compared with the cluster model by the scoreboard (the model takes every push's
// drop decision from the unit model through the unit monitor); here the agent counts B codes.
class top_wq_agent;
  localparam logic [23:0] PushPage = 24'h21_0000;
  localparam int unsigned Window = dl_pkg::WqPushWindow;
  localparam logic [7:0] TagWork = 8'h5A;
  localparam logic [7:0] TagTerminate = 8'hE7;

  top_cfg                              cfg;
  top_host                             host;
  dl_common_tb_pkg::dl_tb_report       rpt;
  logic                          [7:0] affinity       [8];
  int unsigned                         serial;
  int unsigned                         bursts;
  int unsigned                         beats;
  int unsigned                         slverr_bursts;
  int unsigned                         bad_strobe_pct;

  function new(top_cfg cfg, top_host host);
    this.cfg       = cfg;
    this.host      = host;
    rpt            = new("wq_agent");
    serial         = 1;
    bad_strobe_pct = 0;
    foreach (affinity[q]) affinity[q] = '1;
  endfunction

  function logic [63:0] make(int unsigned q, logic [7:0] tag);
    logic [31:0] lo;
    logic [31:0] hi;
    lo = {3'(q), 29'(serial)};
    hi = {tag, affinity[q], 16'(serial)};
    serial++;
    return {hi, lo};
  endfunction

  // A burst of beats pushes starting at queue q's window, word index first (each beat's own
  // address picks its queue). Returns the B response.
  task push_burst(int unsigned q, int unsigned first, int unsigned nbeats, output logic [1:0] resp,
                  input logic [7:0] tag = TagWork);
    logic        [63:0] data    [$];
    logic        [ 7:0] strb    [$];
    logic        [63:0] addr;
    bit                 aborted;
    int unsigned        start;
    start = Window * q + 8 * first;
    if (start + 8 * nbeats > 4096) nbeats = (4096 - start) / 8;
    addr = 64'(dl_pkg::SlvSpmOffset) + 64'(PushPage) + 64'(start);
    for (int unsigned i = 0; i < nbeats; i++) begin
      int unsigned bq;
      bq = ((start + 8 * i) / Window) % 8;
      data.push_back(make(bq, tag));
      if ((bad_strobe_pct > 0) && ($urandom_range(99) < bad_strobe_pct)) begin
        strb.push_back(8'($urandom_range(254)));
      end else begin
        strb.push_back(8'hFF);
      end
    end
    host.write_burst(addr, 3, nbeats - 1, data, strb, resp, aborted);
    bursts++;
    beats += nbeats;
    if (resp != 2'b00) slverr_bursts++;
  endtask

  function string stats();
    return $sformatf("wq_agent: %0d push bursts, %0d beats, %0d answered SLVERR", bursts, beats,
                     slverr_bursts);
  endfunction
endclass
