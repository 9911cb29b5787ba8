// top_test_matmul: the requirements' matrix-multiply target. Every core runs top_matmul.c
// (24x24x24 int32 at flow-offload, 6x6x6 at board-mgmt, whose own scratchpad region is 512
// bytes) in independent mode, the matrices in its own region, the code through the caches.
// The program reads its counters right before and right after the kernel (tb_perf_snap); the
// test takes those values from the commit trace (Spike's counters are not the core's, so that
// routine is left out of the Spike comparison) and checks them against its own count of the
// same commits: the minstret difference must equal the instructions the test bench saw retire,
// the mcycle difference the core cycles between the two reads. Figures, one line each:
//   FIGURE top_matmul core<i> ipc        minstret / mcycle over the kernel
//   FIGURE top_matmul core<i> stall_pct  grant-wait (bank-conflict) cycles / mcycle, in percent
//   FIGURE top_matmul ipc_avg            the average of the per-core IPC (target >= 1.1)
//   FIGURE top_matmul stall_pct          all grant-wait cycles / all kernel cycles (target < 8)
// The grant-wait count is also taken at the scratchpad: the cycles in which the core's slot
// requests a bank and is not granted (the scratchpad's per-port wait event, which its aging
// counters and class counters count), between the two reads of mhpmcounter3; the two counts of
// each core must agree.
// The targets are checked at flow-offload only (the requirements measure them there). The
// product is checked against Spike: commits, and every scratchpad byte Spike's run stored in the
// core's region (read back through the slave port), besides the environment's end checks.
class top_test_matmul extends top_test_base;
  localparam int unsigned NumSnaps = 2;
  localparam int unsigned NumCounters = 6;  // mcycle, minstret, mhpmcounter3..6
  localparam real TargetIpc = 1.1;
  localparam real TargetStallPct = 8.0;

  logic        [31:0] snap_lo     [dl_pkg::MaxCores];
  logic        [31:0] snap_hi     [dl_pkg::MaxCores];
  logic        [31:0] counter     [dl_pkg::MaxCores] [NumSnaps] [NumCounters];
  bit                 counter_seen[dl_pkg::MaxCores] [NumSnaps] [NumCounters];
  int unsigned        snaps       [dl_pkg::MaxCores];
  longint             tb_cycle    [dl_pkg::MaxCores] [NumSnaps];
  longint             tb_retired  [dl_pkg::MaxCores] [NumSnaps];
  longint             spm_waits   [dl_pkg::MaxCores] [NumSnaps];
  // Largest difference accepted between the two grant-wait counts of one core over the
  // kernel: none (both count the same request-without-grant cycles of the slot's port).
  localparam longint WaitCountSlack = 0;

  function new(top_cfg cfg);
    super.new(cfg);
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      snap_lo[c] = env.prog_symbol(c, "tb_perf_snap");
      snap_hi[c] = env.prog_symbol(c, "tb_perf_snap_end");
      env.skip_range(c, snap_lo[c], snap_hi[c]);
      snaps[c] = 0;
      for (int unsigned s = 0; s < NumSnaps; s++) begin
        for (int unsigned k = 0; k < NumCounters; k++) counter_seen[c][s][k] = 1'b0;
      end
    end
  endfunction

  // Counter index of a csrr rd, <counter> (csrrs rd, csr, x0), or -1.
  static function int counter_index(logic [31:0] insn);
    if ((insn[6:0] != 7'h73) || (insn[14:12] != 3'b010) || (insn[19:15] != 5'd0)) return -1;
    case (insn[31:20])
      12'hB00: return 0;
      12'hB02: return 1;
      12'hB03: return 2;
      12'hB04: return 3;
      12'hB05: return 4;
      12'hB06: return 5;
      default: return -1;
    endcase
  endfunction

  // Follows one core's commit trace: counts retired instructions and takes the counter values
  // that tb_perf_snap reads. Snapshot k starts with its mcycle read.
  task watch(int unsigned core);
    virtual top_trace_if  vif;
    virtual top_inject_if inj;
    longint               retired;
    longint               waits;
    vif     = top_vifs::trace[core];
    inj     = top_group_base::inj;
    retired = 0;
    waits   = 0;
    forever begin
      @(negedge vif.clk_i);
      if (vif.rst_ni !== 1'b1) continue;
      if ((inj.spm_req_valid[core] === 1'b1) && (inj.spm_gnt[core] !== 1'b1)) waits++;
      for (int s = 0; s < 2; s++) begin
        dl_pkg::dl_trace_t t;
        int                k;
        t = vif.trace[s];
        if (t.valid !== 1'b1) continue;
        if ((t.pc >= snap_lo[core]) && (t.pc < snap_hi[core]) && !t.trap) begin
          k = counter_index(t.insn);
          if (k == 0) begin
            if (snaps[core] < NumSnaps) tb_cycle[core][snaps[core]] = env.ctrl.cycle;
            snaps[core]++;
          end
          if ((k >= 0) && (snaps[core] >= 1) && (snaps[core] <= NumSnaps)) begin
            counter[core][snaps[core]-1][k]      = t.rd_wdata;
            counter_seen[core][snaps[core]-1][k] = 1'b1;
            // minstret reads the count of the instructions before it
            if (k == 1) tb_retired[core][snaps[core]-1] = retired;
            if (k == 2) spm_waits[core][snaps[core]-1] = waits;
          end
        end
        if (!t.trap) retired++;
      end
    end
  endtask

  function longint delta(int unsigned core, int unsigned k);
    return longint'(counter[core][1][k] - counter[core][0][k]);
  endfunction

  function void report_figures();
    real    ipc_sum;
    longint cycles_sum;
    longint stall_sum;
    bit     complete;
    ipc_sum    = 0.0;
    cycles_sum = 0;
    stall_sum  = 0;
    complete   = 1'b1;
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      longint cycles;
      longint insns;
      real    ipc;
      real    stall_pct;
      bit     seen;
      seen = (snaps[c] == NumSnaps);
      for (int unsigned s = 0; s < NumSnaps; s++) begin
        for (int unsigned k = 0; k < NumCounters; k++) seen &= counter_seen[c][s][k];
      end
      env.rpt.check(seen, $sformatf(
                    "core%0d: %0d counter snapshots, not all counters read", c, snaps[c]));
      if (!seen) begin
        complete = 1'b0;
        continue;
      end
      cycles = delta(c, 0);
      insns  = delta(c, 1);
      env.rpt.check(insns == tb_retired[c][1] - tb_retired[c][0], $sformatf(
                    "core%0d: minstret counted %0d kernel instructions, %0d retired",
                    c,
                    insns,
                    tb_retired[c][1] - tb_retired[c][0]
                    ));
      env.rpt.check(cycles == tb_cycle[c][1] - tb_cycle[c][0], $sformatf(
                    "core%0d: mcycle counted %0d kernel cycles, %0d core cycles",
                    c,
                    cycles,
                    tb_cycle[c][1] - tb_cycle[c][0]
                    ));
      begin
        longint port_waits;
        longint diff;
        port_waits = spm_waits[c][1] - spm_waits[c][0];
        diff       = delta(c, 2) - port_waits;
        $display("core%0d kernel: grant-wait %0d at the core, %0d at the scratchpad port", c,
                 delta(c, 2), port_waits);
        env.rpt.check((diff <= WaitCountSlack) && (-diff <= WaitCountSlack), $sformatf(
                      "core%0d: %0d grant-wait cycles counted by the core, %0d at the port",
                      c, delta(c, 2), port_waits));
      end
      env.rpt.check(cycles > 0, $sformatf("core%0d: empty kernel window", c));
      if (cycles <= 0) begin
        complete = 1'b0;
        continue;
      end
      ipc       = real'(insns) / real'(cycles);
      stall_pct = 100.0 * real'(delta(c, 2)) / real'(cycles);
      ipc_sum += ipc;
      cycles_sum += cycles;
      stall_sum += delta(c, 2);
      $display("core%0d kernel: %0d cycles, %0d instructions, %0d grant-wait, %0d load-use, %0d %s",
               c, cycles, insns, delta(c, 2), delta(c, 3), delta(c, 4),
               $sformatf("fetch-miss, %0d mispredict-refill cycles", delta(c, 5)));
      $display("FIGURE top_matmul core%0d ipc %0.3f", c, ipc);
      $display("FIGURE top_matmul core%0d stall_pct %0.2f", c, stall_pct);
    end
    if (!complete) return;
    begin
      real ipc_avg;
      real stall_pct;
      ipc_avg   = ipc_sum / real'(cfg.num_cores);
      stall_pct = 100.0 * real'(stall_sum) / real'(cycles_sum);
      $display("FIGURE top_matmul ipc_avg %0.3f (target >= %0.1f)", ipc_avg, TargetIpc);
      $display("FIGURE top_matmul stall_pct %0.2f (target < %0.1f)", stall_pct, TargetStallPct);
      if (cfg.cfg == dl_pkg::dl_cfg_preset(0)) begin
        env.rpt.check(ipc_avg >= TargetIpc, $sformatf(
                      "average IPC %0.3f below the target %0.1f", ipc_avg, TargetIpc));
        env.rpt.check(
          stall_pct < TargetStallPct, $sformatf(
          "bank-conflict stalls %0.2f %% of cycles, target < %0.1f %%", stall_pct, TargetStallPct));
      end else begin
        $display("top_matmul: targets apply at flow-offload only; figures not checked");
      end
    end
  endfunction

  // Every 512-byte block of a core's region in which Spike's run stored a byte is read through
  // the slave port (one 64-beat burst of 8 bytes) and each stored byte compared.
  task check_regions();
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      logic [31:0] base;
      int unsigned compared;
      base     = cfg.spm_own(c);
      compared = 0;
      for (int unsigned blk = 0; blk < cfg.region_bytes / 512; blk++) begin
        logic [31:0] lo;
        bit          used;
        logic [63:0] data    [$];
        logic [ 1:0] resp    [$];
        bit          aborted;
        lo   = base + 32'(512 * blk);
        used = 1'b0;
        for (int unsigned i = 0; i < 512; i++) used |= env.ref_mem.spm.exists(lo + 32'(i));
        if (!used) continue;
        env.host.read_burst(cfg.slv_spm(lo), 3, 63, data, resp, aborted);
        env.rpt.check(!aborted && (data.size() == 64), $sformatf(
                      "core%0d region block %0d: %0d beats read", c, blk, data.size()));
        foreach (data[i]) begin
          env.expect_resp($sformatf("core%0d region read at %h", c, lo + 32'(8 * i)), resp[i],
                          2'b00);
          for (int b = 0; b < 8; b++) begin
            logic [31:0] a;
            a = lo + 32'(8 * i + b);
            if (env.ref_mem.spm.exists(a)) begin
              compared++;
              env.rpt.check(
                data[i][8*b+:8] == env.ref_mem.spm[a], $sformatf(
                "scratchpad byte %h: %h, Spike left %h", a, data[i][8*b+:8], env.ref_mem.spm[a]));
            end
          end
        end
      end
      $display("core%0d: %0d scratchpad bytes of its region compared with Spike", c, compared);
      env.rpt.check(compared >= 3 * 36 * 4, $sformatf(
                    "core%0d: only %0d region bytes compared", c, compared));
    end
  endtask

  virtual task body();
    for (int unsigned c = 0; c < cfg.num_cores; c++) begin
      automatic int unsigned k = c;
      fork
        watch(k);
      join_none
    end
    env.boot();
    env.wait_cores();
    report_figures();
    check_regions();
  endtask
endclass
