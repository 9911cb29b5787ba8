// dl_spm_port_gnt: the grant of each scratchpad port, the OR of the banks' grants to it. A port
// requests one bank at a time, so at most one bank grants it.
// Timing: kept as a module of its own in synthesis (keep_hierarchy). The OR is the last step of
// the grant loop inside the scratchpad; the mapper sees no port budget and, mapping the whole
// scratchpad at once, builds it as a chain of wide OR cells on a path it takes for short.
// Mapped alone and in groups of three on kept nets (NOR, NAND, OR), each OR is three short
// levels. The output is meant for the port alone; the scratchpad's own uses of the grant take
// an OR of their own.
// Latency: combinational. No handshake.
(* keep_hierarchy *)
module dl_spm_port_gnt #(
  parameter int unsigned NumPorts = 1,
  parameter int unsigned NumBanks = 1
) (
  input  logic [NumBanks-1:0][NumPorts-1:0] bank_gnt_i,  // grant of each bank, per port
  output logic [NumPorts-1:0]               gnt_o        // grant of each port
);

  if ((NumPorts < 1) || (NumBanks < 1)) begin : gen_size_check
    $fatal(1, "dl_spm_port_gnt: no port or no bank");
  end

  // Per port, the OR in three levels of short cells with kept nets between them: NOR of groups
  // of three bank grants, NAND of groups of three NOR outputs, then the OR of what is left.
  localparam int unsigned GroupBits = 3;
  localparam int unsigned NumNor = (NumBanks + GroupBits - 1) / GroupBits;
  localparam int unsigned NumNand = (NumNor + GroupBits - 1) / GroupBits;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    (* keep *)logic [ NumNor-1:0] none_in_group;  // no bank of the group grants p
    (* keep *)logic [NumNand-1:0] any_in_group;  // a bank of the group of groups grants p

    always_comb begin : proc_nor
      for (int unsigned g = 0; g < NumNor; g++) begin
        none_in_group[g] = 1'b1;
        for (int unsigned b = g * GroupBits; (b < (g + 1) * GroupBits) && (b < NumBanks); b++) begin
          none_in_group[g] &= !bank_gnt_i[b][p];
        end
      end
    end

    always_comb begin : proc_nand
      for (int unsigned h = 0; h < NumNand; h++) begin
        any_in_group[h] = 1'b0;
        for (int unsigned g = h * GroupBits; (g < (h + 1) * GroupBits) && (g < NumNor); g++) begin
          any_in_group[h] |= !none_in_group[g];
        end
      end
    end

    assign gnt_o[p] = |any_in_group;
  end

endmodule
