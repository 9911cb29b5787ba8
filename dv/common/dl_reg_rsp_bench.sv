// dl_reg_rsp_bench: one dl_reg_rsp (ReadyWhileTaken as given) against a model of the common-cells
// specification: a request is taken when no response waits or (ReadyWhileTaken) the waiting one
// is taken in the same cycle; its response
// (read data, 0 for a write; error = not read_ok; source) is valid from the next cycle and
// holds until taken. Random request, write, answer and ready rates, and an asynchronous reset
// under traffic. done at the end.
module dl_reg_rsp_bench #(
  parameter bit ReadyWhileTaken = 1'b1
) (
  input logic clk
);
  import dl_common_tb_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned SrcBits = dl_pkg::RegSrcBits;

  logic                              rst_n;
  logic                              req_valid;
  logic                              req_we;
  logic                [SrcBits-1:0] req_src;
  logic                              req_ready;
  logic                              accept;
  logic                [       31:0] read_data;
  logic                              read_ok;
  logic                              rsp_valid;
  logic                              rsp_ready;
  dl_pkg::dl_reg_rsp_t               rsp;

  dl_reg_rsp #(
    .ReadyWhileTaken(ReadyWhileTaken)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .req_valid_i(req_valid),
    .req_we_i   (req_we),
    .req_src_i  (req_src),
    .req_ready_o(req_ready),
    .accept_o   (accept),
    .read_data_i(read_data),
    .read_ok_i  (read_ok),
    .rsp_valid_o(rsp_valid),
    .rsp_ready_i(rsp_ready),
    .rsp_o      (rsp)
  );

  dl_tb_report         report = new($sformatf("reg_rsp ReadyWhileTaken=%0d", ReadyWhileTaken));
  bit                  model_valid;
  dl_pkg::dl_reg_rsp_t model_rsp;
  int unsigned         cycle;
  int unsigned         req_pct;
  int unsigned         ready_pct;
  int unsigned         taken;
  int unsigned         back_to_back;
  int unsigned         held;

  // Inputs change just after each edge; the checks sample just before the next edge.
  always @(posedge clk) begin
    cycle++;
    if (cycle % 500 == 1) begin
      req_pct   = $urandom_range(100, 0);
      ready_pct = $urandom_range(100, 0);
    end
    if (!rst_n) begin
      model_valid = 1'b0;
    end else begin
      bit ready_exp;
      ready_exp = !model_valid || (ReadyWhileTaken && rsp_ready);
      report.check(req_ready === ready_exp, $sformatf("req_ready %b, model %b", req_ready, ready_exp
                   ));
      report.check(accept === (req_valid && ready_exp), $sformatf("accept %b", accept));
      report.check(rsp_valid === model_valid, $sformatf(
                   "rsp_valid %b, model %b", rsp_valid, model_valid));
      if (model_valid) begin
        report.check(rsp === model_rsp, $sformatf("response %h, model %h", rsp, model_rsp));
      end
      if (model_valid && rsp_ready) begin
        taken++;
        back_to_back += req_valid ? 1 : 0;
      end
      held += (model_valid && !rsp_ready) ? 1 : 0;
      if (model_valid && rsp_ready) begin
        model_valid = 1'b0;
      end
      if (req_valid && ready_exp) begin
        model_valid     = 1'b1;
        model_rsp.rdata = req_we ? '0 : read_data;
        model_rsp.err   = !read_ok;
        model_rsp.src   = req_src;
      end
    end
    #0.2;
    req_valid <= dl_tb_chance(req_pct);
    req_we    <= dl_tb_chance(40);
    req_src   <= SrcBits'($urandom);
    read_data <= $urandom;
    read_ok   <= dl_tb_chance(80);
    rsp_ready <= dl_tb_chance(ready_pct);
    if (cycle == Cycles) begin
      report.check(
        taken > 1000 && back_to_back > 100 && held > 100, $sformatf(
        "responses taken %0d, back to back %0d, held %0d cycles", taken, back_to_back, held));
      report.summary();
      done = 1'b1;
    end
  end

  bit done;

  initial begin
    done      = 1'b0;
    cycle     = 0;
    req_pct   = 50;
    ready_pct = 50;
    req_valid = 1'b0;
    req_we    = 1'b0;
    req_src   = '0;
    read_data = '0;
    read_ok   = 1'b1;
    rsp_ready = 1'b0;
    rst_n     = 1'b0;
    repeat (2) @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    #0.7 rst_n = 1'b0;
    @(posedge clk);
    #0.1 rst_n = 1'b1;
  end

endmodule
