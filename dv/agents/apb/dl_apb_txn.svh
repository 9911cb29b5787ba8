// dl_apb_txn: one APB4 transfer: address, direction, write data and strobes, protection, and
// once complete the read data, PSLVERR, the wait states (access-phase cycles with PREADY low)
// and whether a reset aborted it.
class dl_apb_txn;
  logic        [31:0] addr;
  bit                 write;
  logic        [31:0] wdata;
  logic        [ 3:0] strb;
  logic        [ 2:0] prot;
  logic        [31:0] rdata;
  bit                 slverr;
  int unsigned        wait_states;
  bit                 done;
  bit                 aborted;
  longint             start_cycle;
  longint             end_cycle;

  function new();
    addr        = '0;
    write       = 1'b0;
    wdata       = '0;
    strb        = 4'hf;
    prot        = 3'b000;
    rdata       = '0;
    slverr      = 1'b0;
    wait_states = 0;
    done        = 1'b0;
    aborted     = 1'b0;
  endfunction

  function string sprint();
    if (write) begin
      return $sformatf("APB write %h <- %h strb %h%s", addr, wdata, strb, slverr ? " SLVERR" : "");
    end
    return $sformatf("APB read %h -> %h%s", addr, rdata, slverr ? " SLVERR" : "");
  endfunction
endclass
