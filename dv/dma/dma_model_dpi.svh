// dma_model_dpi: the DPI-C imports of the DMA model (dv/model/dma_dpi.cc), for every package
// that uses dma_ref_model.
import "DPI-C" function chandle dl_dma_model_create(int channels, int spm_bytes,
                                                    int fabric_seed, int beat_bytes,
                                                    int fabric_upper);
import "DPI-C" function void dl_dma_model_destroy(chandle h);
import "DPI-C" function void dl_dma_model_spm_init(chandle h, int word, int data);
import "DPI-C" function void dl_dma_model_add_error(chandle h, int space, longint lo,
                                                    longint hi, bit on_read, bit on_write);
import "DPI-C" function int dl_dma_model_push(chandle h, int channel, int src, int dst,
                                              int len, int rows, int src_stride,
                                              int dst_stride);
import "DPI-C" function void dl_dma_model_abort(chandle h, int channel);
import "DPI-C" function string dl_dma_model_complete(chandle h, int channel, int status,
                                                     bit region);
import "DPI-C" function void dl_dma_model_reset(chandle h);
import "DPI-C" function void dl_dma_model_drop_last(chandle h, int channel);
import "DPI-C" function int dl_dma_model_pending(chandle h, int channel);
import "DPI-C" function int dl_dma_model_expected_mask(chandle h, int channel, int index);
import "DPI-C" function int dl_dma_model_completed(chandle h, int status);
import "DPI-C" function string dl_dma_model_describe(chandle h, int channel, int index);
import "DPI-C" function bit dl_dma_model_fabric_byte(chandle h, longint addr,
                                                     output int value);
import "DPI-C" function bit dl_dma_model_spm_byte(chandle h, int offset, output int value);
import "DPI-C" function int dl_dma_model_fabric_snapshot(chandle h);
import "DPI-C" function longint dl_dma_model_fabric_snapshot_addr(chandle h, int index);

