# DMA engine (dl_dma): the unit test bench and its tests are in dv/dma/tests.mk. The lint
# wrapper is registered by dv/dma_lint/unit.mk.
include dv/dma/tests.mk
