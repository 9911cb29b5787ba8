// dl_fpu_csa_tree: carry-save reduction of Rows addends of Width bits to a sum row and a carry
// row whose sum equals the sum of the inputs modulo 2^Width.
// Structure: levels of 3:2 carry-save adders (full adders without carry propagation); each level
// turns every group of three rows into two and passes the rest, so that the depth is about
// log1.5(Rows / 2) full-adder delays and no carry runs along a row.
// Latency: combinational. No handshake.
module dl_fpu_csa_tree #(
  parameter int unsigned Rows  = 3,
  parameter int unsigned Width = 8
) (
  input  logic [ Rows-1:0][Width-1:0] rows_i,
  output logic [Width-1:0]            sum_o,
  output logic [Width-1:0]            carry_o
);

  if (Rows < 2) begin : gen_rows_check
    $fatal(1, "dl_fpu_csa_tree: Rows must be at least 2");
  end
  if (Width < 2) begin : gen_width_check
    $fatal(1, "dl_fpu_csa_tree: Width must be at least 2");
  end

  // Rows left after one carry-save level.
  function automatic int unsigned rows_after(input int unsigned rows);
    return 2 * (rows / 3) + (rows % 3);
  endfunction

  function automatic int unsigned num_levels(input int unsigned rows);
    int unsigned levels;
    int unsigned left;
    levels = 0;
    left   = rows;
    while (left > 2) begin
      left   = rows_after(left);
      levels = levels + 1;
    end
    return levels;
  endfunction

  // Rows present before carry-save level l.
  function automatic int unsigned rows_at(input int unsigned l);
    int unsigned rows;
    rows = Rows;
    for (int unsigned k = 0; k < l; k++) rows = rows_after(rows);
    return rows;
  endfunction

  localparam int unsigned Levels = num_levels(Rows);

  // level[0] holds the input rows, level[l + 1] the rows after carry-save level l; the rows past
  // a level's count are zero.
  // verilator lint_off UNUSEDSIGNAL
  logic [Levels:0][Rows-1:0][Width-1:0] level;
  // verilator lint_on UNUSEDSIGNAL
  assign level[0] = rows_i;

  for (genvar l = 0; l < Levels; l++) begin : gen_csa_level
    localparam int unsigned RowsIn = rows_at(l);
    localparam int unsigned Groups = RowsIn / 3;
    localparam int unsigned RowsOut = rows_after(RowsIn);
    for (genvar g = 0; g < Groups; g++) begin : gen_group
      assign level[l+1][2*g] = level[l][3*g] ^ level[l][3*g+1] ^ level[l][3*g+2];
      assign level[l+1][2*g+1] = ((level[l][3*g] & level[l][3*g+1]) |
                                  (level[l][3*g] & level[l][3*g+2]) |
                                  (level[l][3*g+1] & level[l][3*g+2])) << 1;
    end
    for (genvar r = 3 * Groups; r < RowsIn; r++) begin : gen_pass
      assign level[l+1][r-Groups] = level[l][r];
    end
    for (genvar r = RowsOut; r < Rows; r++) begin : gen_zero
      assign level[l+1][r] = '0;
    end
  end

  assign sum_o   = level[Levels][0];
  assign carry_o = level[Levels][1];

endmodule
