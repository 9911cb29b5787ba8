// dl_apb_if: one APB4 link (requester to completer) on its clock, for the class-based APB agent.
// The requester's signals are driven by dl_apb_driver; the completer's by the design through
// the test bench. Every signal also has a copy registered at the rising edge (s_*): the agent
// drives and samples at the falling edge and reads the copies, so it sees the values that the
// completer sampled at the last rising edge, free of races with the design's flops.
// Protocol rules are checked here by concurrent assertions (and by dl_apb_checker, which counts
// them in the test's report): PENABLE only with PSEL, an access phase follows exactly one setup
// phase, the payload and PSEL stay stable from setup until PREADY, PENABLE falls after PREADY.
interface dl_apb_if (
  input logic clk_i,
  input logic rst_ni
);
  logic [31:0] paddr;
  logic [ 2:0] pprot;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  logic        s_rst_n;
  logic [31:0] s_paddr;
  logic [ 2:0] s_pprot;
  logic        s_psel;
  logic        s_penable;
  logic        s_pwrite;
  logic [31:0] s_pwdata;
  logic [ 3:0] s_pstrb;
  logic        s_pready;
  logic [31:0] s_prdata;
  logic        s_pslverr;

  always @(posedge clk_i) begin
    s_rst_n   <= rst_ni;
    s_paddr   <= paddr;
    s_pprot   <= pprot;
    s_psel    <= psel;
    s_penable <= penable;
    s_pwrite  <= pwrite;
    s_pwdata  <= pwdata;
    s_pstrb   <= pstrb;
    s_pready  <= pready;
    s_prdata  <= prdata;
    s_pslverr <= pslverr;
  end

  initial begin
    paddr   = '0;
    pprot   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
  end

  // Requester rules (AMBA APB4, operating states IDLE, SETUP, ACCESS).
  property p_enable_needs_sel;
    @(posedge clk_i) disable iff (!rst_ni) penable |-> psel;
  endproperty
  property p_setup_then_access;
    @(posedge clk_i) disable iff (!rst_ni) (psel && !penable) |=> (psel && penable);
  endproperty
  property p_access_after_setup;
    @(posedge clk_i) disable iff (!rst_ni) (psel && penable && !$past(
      psel
    )) |-> 1'b0;
  endproperty
  property p_stable_until_ready;
    @(posedge clk_i) disable iff (!rst_ni) (psel && !(penable && pready)) |=> (psel && $stable(
      paddr
    ) && $stable(
      pwrite
    ) && $stable(
      pwdata
    ) && $stable(
      pstrb
    ) && $stable(
      pprot
    ));
  endproperty
  property p_enable_falls_after_ready;
    @(posedge clk_i) disable iff (!rst_ni) (psel && penable && pready) |=> !penable;
  endproperty
  property p_response_known;
    @(posedge clk_i) disable iff (!rst_ni) (psel && penable) |-> !$isunknown(
      pready
    );
  endproperty
  property p_read_data_known;
    @(posedge clk_i) disable iff (!rst_ni) (psel && penable && pready && !pwrite) |-> !$isunknown(
      {prdata, pslverr}
    );
  endproperty

  a_enable_needs_sel :
  assert property (p_enable_needs_sel)
  else $error("dl_apb_if: PENABLE without PSEL");
  a_setup_then_access :
  assert property (p_setup_then_access)
  else $error("dl_apb_if: setup phase not followed by the access phase");
  a_access_after_setup :
  assert property (p_access_after_setup)
  else $error("dl_apb_if: access phase without a setup phase");
  a_stable_until_ready :
  assert property (p_stable_until_ready)
  else $error("dl_apb_if: PSEL or payload changed before PREADY");
  a_enable_falls_after_ready :
  assert property (p_enable_falls_after_ready)
  else $error("dl_apb_if: PENABLE held after the transfer completed");
  a_response_known :
  assert property (p_response_known)
  else $error("dl_apb_if: PREADY unknown in the access phase");
  a_read_data_known :
  assert property (p_read_data_known)
  else $error("dl_apb_if: PRDATA or PSLVERR unknown at the end of a read");
endinterface
