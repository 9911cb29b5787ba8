// tb_cfg_valid: test of the configuration check dl_pkg::dl_cfg_valid, which stops elaboration of
// every module given a configuration outside the specification. Both shipped presets must pass;
// each preset with one figure that the requirements fix changed must fail: the AXI slave port's
// 64-bit data, 40-bit address and 4-bit ID, the master port's 6-bit ID and 16-beat bursts, the
// 32-byte line, the 64 interrupt lines with eight priority levels, two triggers per core, the
// four-entry return stack, a backup set per pair and core counts that form pairs and triples.
// The check is called at run time here, so that a rule it misses fails this test, where an
// elaboration-time check could only stop a build.
module tb_cfg_valid;
  import dl_common_tb_pkg::*;

  typedef dl_pkg::dl_cfg_t cfg_t;

  dl_tb_report rpt = new("cfg_valid");

  localparam int unsigned NumVariants = 17;

  // Variant k of a configuration: one figure that the specification fixes, changed.
  function automatic cfg_t variant(cfg_t base, int unsigned k);
    cfg_t c;
    c = base;
    case (k)
      0:  c.AxiAddrBits = 39;
      1:  c.AxiAddrBits = 41;
      2:  c.SlvIdBits = 3;
      3:  c.SlvIdBits = 5;
      4:  c.MstIdBits = 5;
      5:  c.MstIdBits = 7;
      6:  c.SlvDataBits = 32;
      7:  c.SlvDataBits = 128;
      8:  c.MaxBurstBeats = 8;
      9:  c.LineBytes = 64;
      10: c.NumIrqLines = 32;
      11: c.NumIrqPrio = 4;
      12: c.NumTriggers = 1;
      13: c.RasDepth = 8;
      14: c.NumBackupSets = base.NumBackupSets + 1;
      15: begin
        c.NumCores      = 4;
        c.NumBackupSets = 2;
      end
      default: begin
        c.NumCores      = 0;
        c.NumBackupSets = 0;
      end
    endcase
    return c;
  endfunction

  function automatic string variant_name(int unsigned k);
    string names[NumVariants] = '{
      "AxiAddrBits 39",
      "AxiAddrBits 41",
      "SlvIdBits 3",
      "SlvIdBits 5",
      "MstIdBits 5",
      "MstIdBits 7",
      "SlvDataBits 32",
      "SlvDataBits 128",
      "MaxBurstBeats 8",
      "LineBytes 64",
      "NumIrqLines 32",
      "NumIrqPrio 4",
      "NumTriggers 1",
      "RasDepth 8",
      "a backup set too many",
      "four cores",
      "no core"
    };
    return names[k];
  endfunction

  task automatic check_preset(cfg_t base, string preset);
    rpt.check(dl_pkg::dl_cfg_valid(base), $sformatf("%s rejected", preset));
    for (int unsigned k = 0; k < NumVariants; k++) begin
      rpt.check(!dl_pkg::dl_cfg_valid(variant(base, k)), $sformatf(
                "%s with %s accepted", preset, variant_name(k)));
    end
  endtask

  initial begin
    check_preset(dl_pkg::DlCfgFlowOffload, "flow-offload");
    check_preset(dl_pkg::DlCfgBoardMgmt, "board-mgmt");
    dl_tb_report::finish_all();
  end
endmodule
