// dl_onehot_to_bin_tb: dl_onehot_to_bin at widths 1, 2, 3, 4, 5, 8, 16 and 33: every one-hot
// input gives the index of its bit, the zero input gives 0. Inputs with more than one bit set
// break the cell's $onehot0 assertion and are not applied. Ends with PASS or FAIL.
module dl_onehot_to_bin_tb;
  import dl_common_tb_pkg::*;

  localparam int unsigned NumWidths = 8;
  localparam int unsigned Widths[NumWidths] = '{1, 2, 3, 4, 5, 8, 16, 33};

  dl_tb_report report = new("onehot_to_bin");
  logic [NumWidths-1:0] done;
  // The cell's assertion samples at the clock edge once reset is released: every input applied
  // is held over at least one edge.
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #0.25 clk = !clk;
  initial #0.6 rst_n = 1'b1;

  for (genvar i = 0; i < NumWidths; i++) begin : gen_width
    localparam int unsigned Width = Widths[i];
    localparam int unsigned BinBits = (Width > 1) ? $clog2(Width) : 1;

    logic [  Width-1:0] onehot;
    logic [BinBits-1:0] bin;

    dl_onehot_to_bin #(
      .Width(Width)
    ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .onehot_i(onehot),
      .bin_o   (bin)
    );

    initial begin
      done[i] = 1'b0;
      onehot  = '0;
      #1;
      report.check(bin === '0, $sformatf("width %0d: zero input gives %0d", Width, bin));
      for (int unsigned k = 0; k < Width; k++) begin
        onehot = '0;
        onehot[k] = 1'b1;
        #1;
        report.check(bin === BinBits'(k), $sformatf("width %0d: bit %0d gives %0d", Width, k,
                                                    bin));
      end
      done[i] = 1'b1;
    end
  end

  initial begin
    wait (&done);
    report.summary();
    dl_tb_report::finish_all();
  end

  initial begin
    #1ms;
    dl_tb_report::timeout("onehot_to_bin did not finish");
  end

endmodule
