// top_test_traps: the core's synchronous exceptions at the top level. Every core runs
// top_traps.S: accesses to address-map holes, AMO and LR/SC to a peripheral register and to the
// fabric region, misaligned accesses in every region, PMP-denied scratchpad accesses and a
// machine CSR read in U mode, ecall from U, illegal instructions and ebreak, and instruction
// fetches from a peripheral register, a hole and the own and another core's scratchpad region.
// Expected traps are Spike's (the commit traces are compared throughout, and the program checks
// mcause, mepc and mtval against the architecture's error table and the core document): every
// address used lies outside Spike's memories except the scratchpad fetch targets, for which
// Spike runs the reference build, whose tb_xfetch_setup .. tb_xfetch_setup_end locks a PMP
// entry without execute over the scratchpad; that routine is left out of the comparison (the
// core runs nops of the same size there). Check besides the commits and the end checks: the
// fabric addresses of the AMO and LR/SC (tb_fab_nomem, 256 bytes per core) see no AXI burst,
// since the data router answers those accesses itself with an error (the memory agent answers
// SLVERR there and counts the bursts).
class top_test_traps extends top_test_base;
  localparam int Shots = 1000;

  dl_axi_agent_pkg::dl_axi_err_region nomem[$];

  function new(top_cfg cfg);
    super.new(cfg);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      logic [31:0] lo;
      env.skip_range(c, env.prog_symbol(c, "tb_xfetch_setup"),
                     env.prog_symbol(c, "tb_xfetch_setup_end"));
      lo = env.prog_symbol(c, "tb_fab_nomem");
      nomem.push_back(env.mem.add_error(64'(lo), 64'(lo) + 64'd256, 2'b10, Shots));
    end
  endfunction

  virtual task body();
    env.boot();
    env.wait_cores();
    foreach (nomem[c]) begin
      env.rpt.check(nomem[c].shots == Shots, $sformatf(
                    "core%0d: %0d AXI bursts to %h, where only AMO and LR/SC go (expected none)",
                    c, Shots - nomem[c].shots, nomem[c].lo));
    end
  endtask
endclass
