# DMA unit (rtl/dma): lint top. The reorder buffer is a RAM macro at flow-offload, so the
# simulation models of the macros (rtl/common/tech_models.f, not read by synthesis) come along.
LINT_UNIT_TOPS += dl_dma_lint
LINT_FILES_dl_dma_lint := rtl/dma/dma.f rtl/common/tech_models.f
