-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/dma/dl_dma_pkg.sv
rtl/dma/dl_dma_rowgen.sv
rtl/dma/dl_dma_rd.sv
rtl/dma/dl_dma_buf.sv
rtl/dma/dl_dma_realign.sv
rtl/dma/dl_dma_wr.sv
rtl/dma/dl_dma_seq.sv
rtl/dma/dl_dma_chan.sv
rtl/dma/dl_dma_spm.sv
rtl/dma/dl_dma_regs.sv
rtl/dma/dl_dma.sv
