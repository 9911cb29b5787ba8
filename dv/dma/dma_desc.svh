// dma_desc: one DMA descriptor as the test bench builds it (core-view addresses; bytes per row,
// rows, strides, tag) with the bookkeeping of its run: channel, model number, destination slot,
// the fault the generator injected into it and the completion entry the design reported.
class dma_desc;
  logic [31:0] src;
  logic [31:0] dst;
  int unsigned len;          // bytes per row
  int unsigned rows = 1;     // 1: 1D
  int unsigned src_stride;
  int unsigned dst_stride;
  // bookkeeping
  int unsigned ch;
  int          number = -1;  // the model's number
  int          slot = -1;    // destination slot, freed at completion
  int          slot2 = -1;   // region-end area of an illegal-row descriptor
  string       fault = "";   // injected fault, for messages
  logic [15:0] tag;          // CH_PUSH.TAG, returned in the completion entry
  int          status = -1;  // completion status code
  bit          region;       // completion REGION flag
  longint      push_cycle;
  longint      done_cycle;

  function bit is_2d();
    return rows > 1;
  endfunction

  // Bytes from the first to the last byte of a side, strides included.
  function int unsigned src_extent();
    return (rows - 1) * src_stride + len;
  endfunction

  function int unsigned dst_extent();
    return (rows - 1) * dst_stride + len;
  endfunction

  function int unsigned bytes();
    return rows * len;
  endfunction

  function string sprint();
    return $sformatf("ch %0d #%0d tag %h %h -> %h len %0d rows %0d strides %0d/%0d%s", ch,
                     number, tag, src, dst, len, rows, src_stride, dst_stride,
                     (fault == "") ? "" : {" fault ", fault});
  endfunction
endclass
