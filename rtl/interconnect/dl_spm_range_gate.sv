// dl_spm_range_gate: a core slot's scratchpad request valid: the request valid and an enable,
// passed only for an address inside the scratchpad range (a power-of-two range aligned to its
// size, so the decode is the equality of the address bits above it with those of SpmBase).
// Timing: kept as a module of its own in synthesis (keep_hierarchy). The valid leaves the data
// router on the scratchpad grant loop with 150 ps for this decode; the mapper sees neither that
// budget nor the port's arrival and, in the router as a whole, builds the equality as a chain of
// wide OR cells shared with the router's other decodes. Mapped alone, the equality is the
// module's only path and is built for delay, and it drives nothing but the valid.
// Latency: combinational. No handshake.
(* keep_hierarchy *)
module dl_spm_range_gate #(
  parameter  dl_pkg::dl_cfg_t Cfg           = dl_pkg::DlCfgFlowOffload,
  localparam int unsigned     SpmOffsetBits = $clog2(dl_pkg::dl_spm_bytes(Cfg))
) (
  input  logic                    valid_i,   // request valid
  input  logic                    enable_i,  // from a register: the requester may send
  input  logic [31:SpmOffsetBits] addr_i,    // address bits above the scratchpad range
  output logic                    valid_o    // request valid to the scratchpad
);

  localparam int unsigned SpmBytes = dl_pkg::dl_spm_bytes(Cfg);

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_spm_range_gate: invalid configuration");
  end
  if (!dl_pkg::dl_is_pow2(SpmBytes) || ((dl_pkg::SpmBase % SpmBytes) != 0)) begin : gen_spm_check
    $fatal(1, "dl_spm_range_gate: the scratchpad must be a power-of-two range aligned to its size");
  end

  // The equality in groups of three bits, each group's match a kept net, then one AND of the
  // group matches with the valid and the enable: two short levels.
  localparam int unsigned MatchBits = 32 - SpmOffsetBits;
  localparam int unsigned GroupBits = 3;
  localparam int unsigned NumGroups = (MatchBits + GroupBits - 1) / GroupBits;

  logic [MatchBits-1:0] addr_bits;
  logic [MatchBits-1:0] base_bits;
  (* keep *)logic [NumGroups-1:0] group_match;

  assign addr_bits = addr_i;
  assign base_bits = dl_pkg::SpmBase[31:SpmOffsetBits];

  always_comb begin : proc_groups
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_match[g] = 1'b1;
      for (int unsigned i = g * GroupBits; (i < (g + 1) * GroupBits) && (i < MatchBits); i++) begin
        group_match[g] &= (addr_bits[i] == base_bits[i]);
      end
    end
  end

  assign valid_o = valid_i && enable_i && (&group_match);

endmodule
