// dma_ref_model: the SystemVerilog face of the C++ DMA model (dv/model, DmaModel) over DPI.
// Descriptors enter in push order per channel; each status the DMA reports is handed to
// complete(), which returns the model's verdict and applies the descriptor to the model's
// memories. Status codes are the DMA document's (OK 1, READ_ERROR 2, WRITE_ERROR 3, ABORTED 4).
class dma_ref_model;
  chandle handle;

  function new(int unsigned channels, int unsigned spm_bytes, int unsigned fabric_seed,
               int unsigned beat_bytes, int unsigned fabric_upper);
    handle = dl_dma_model_create(int'(channels), int'(spm_bytes), int'(fabric_seed),
                                 int'(beat_bytes), int'(fabric_upper));
  endfunction

  function void spm_init(int unsigned word, logic [31:0] data);
    dl_dma_model_spm_init(handle, int'(word), int'(data));
  endfunction

  function void add_error(int space, longint lo, longint hi, bit on_read, bit on_write);
    dl_dma_model_add_error(handle, space, lo, hi, on_read, on_write);
  endfunction

  function int push(int unsigned ch, dma_desc d);
    return dl_dma_model_push(handle, int'(ch), int'(d.src), int'(d.dst), int'(d.len),
                             int'(d.rows), int'(d.src_stride), int'(d.dst_stride));
  endfunction

  function void abort(int unsigned ch);
    dl_dma_model_abort(handle, int'(ch));
  endfunction

  function string complete(int unsigned ch, int status, bit region);
    return dl_dma_model_complete(handle, int'(ch), status, region);
  endfunction

  function void drop_last(int unsigned ch);
    dl_dma_model_drop_last(handle, int'(ch));
  endfunction

  function void reset();
    dl_dma_model_reset(handle);
  endfunction

  function int pending(int unsigned ch);
    return dl_dma_model_pending(handle, int'(ch));
  endfunction

  // The completion entries the model allows for the channel's pending descriptor index (0:
  // the oldest), one bit 2 * status + REGION each.
  function int expected_mask(int unsigned ch, int index);
    return dl_dma_model_expected_mask(handle, int'(ch), index);
  endfunction

  function int completed(int status);
    return dl_dma_model_completed(handle, status);
  endfunction

  function string describe(int unsigned ch, int index);
    return dl_dma_model_describe(handle, int'(ch), index);
  endfunction

  function bit fabric_byte(longint addr, output byte unsigned value);
    int v;
    bit known;
    known = dl_dma_model_fabric_byte(handle, addr, v);
    value = v[7:0];
    return known;
  endfunction

  function bit spm_byte(int unsigned offset, output byte unsigned value);
    int v;
    bit known;
    known = dl_dma_model_spm_byte(handle, int'(offset), v);
    value = v[7:0];
    return known;
  endfunction

  function int fabric_snapshot();
    return dl_dma_model_fabric_snapshot(handle);
  endfunction

  function longint fabric_snapshot_addr(int index);
    return dl_dma_model_fabric_snapshot_addr(handle, index);
  endfunction
endclass
