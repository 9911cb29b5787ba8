// dl_reg_rsp_tb: dl_reg_rsp with ReadyWhileTaken 1 and 0 (dl_reg_rsp_bench). Ends with PASS or
// FAIL.
module dl_reg_rsp_tb;
  import dl_common_tb_pkg::*;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  dl_reg_rsp_bench #(.ReadyWhileTaken(1'b1)) u_taken (.clk(clk));
  dl_reg_rsp_bench #(.ReadyWhileTaken(1'b0)) u_registered (.clk(clk));

  initial begin
    void'($urandom(11));
    fork
      wait (u_taken.done && u_registered.done);
      begin
        repeat (20100) @(posedge clk);
        dl_tb_report::timeout("reg_rsp benches did not finish");
      end
    join_any
    dl_tb_report::finish_all();
  end

endmodule
