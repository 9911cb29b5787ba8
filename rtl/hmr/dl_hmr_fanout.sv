// dl_hmr_fanout: input fan-out of the redundancy unit.
// Each core receives the whole slot-side bundle of one slot: its own (sel_own_i), its pair's main
// slot (sel_pair_i) or its triple's main slot (sel_triple_i). The candidates are constants of the
// configuration and the selects are one-hot flops of dl_hmr, so every bit is one AND-OR of at most
// three sources; the data grant ORs its own slot's grant unselected (a helper's slot grants
// nothing). A core outside every pair ignores sel_pair_i. Purely combinational.
module dl_hmr_fanout #(
  parameter  dl_pkg::dl_cfg_t Cfg       = dl_pkg::DlCfgFlowOffload,
  parameter  type             core_in_t = dl_hmr_pkg::core_in_t,
  localparam int unsigned     NumCores  = Cfg.NumCores
) (
  // from the core slots
  input  core_in_t [NumCores-1:0] slot_in_i,
  // source select per core, one-hot
  input  logic     [NumCores-1:0] sel_own_i,
  input  logic     [NumCores-1:0] sel_pair_i,
  input  logic     [NumCores-1:0] sel_triple_i,
  // to the cores
  output core_in_t [NumCores-1:0] core_in_o
);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_hmr_fanout: invalid configuration");
  end

  localparam int unsigned InBits = $bits(core_in_t);

  typedef logic [InBits-1:0] in_vec_t;

  for (genvar c = 0; c < NumCores; c++) begin : gen_core
    localparam int unsigned TripleMain = dl_hmr_pkg::hmr_triple_of(Cfg, c);

    in_vec_t own_part;
    in_vec_t pair_part;
    in_vec_t triple_part;

    assign own_part    = in_vec_t'(slot_in_i[c]) & {InBits{sel_own_i[c]}};
    assign triple_part = in_vec_t'(slot_in_i[TripleMain]) & {InBits{sel_triple_i[c]}};

    if (dl_hmr_pkg::hmr_in_pair(Cfg, c)) begin : gen_in_pair
      localparam int unsigned PairMain = dl_hmr_pkg::hmr_pair_of(Cfg, c);
      assign pair_part = in_vec_t'(slot_in_i[PairMain]) & {InBits{sel_pair_i[c]}};
    end else begin : gen_no_pair
      // This core belongs to no pair; its pair select is constant 0.
      logic unused_sel_pair;
      assign unused_sel_pair = sel_pair_i[c];
      assign pair_part       = '0;
    end

    // The data grant, on the scratchpad grant loop, takes its own slot's grant without the select
    // (one AND-OR gate less wide): a helper's slot presents no request, so its grant is 0 and
    // the member still receives exactly its main slot's grant (asserted in dl_hmr).
    logic own_gnt;
    logic group_gnt;

    assign own_gnt = slot_in_i[c].data_gnt;
    if (dl_hmr_pkg::hmr_in_pair(Cfg, c)) begin : gen_pair_gnt
      localparam int unsigned PairMain = dl_hmr_pkg::hmr_pair_of(Cfg, c);
      assign group_gnt = (sel_pair_i[c] && slot_in_i[PairMain].data_gnt)
                      || (sel_triple_i[c] && slot_in_i[TripleMain].data_gnt);
    end else begin : gen_triple_gnt
      assign group_gnt = sel_triple_i[c] && slot_in_i[TripleMain].data_gnt;
    end

    always_comb begin : proc_core_in
      core_in_o[c]          = core_in_t'(own_part | pair_part | triple_part);
      core_in_o[c].data_gnt = own_gnt || group_gnt;
    end
  end

endmodule
