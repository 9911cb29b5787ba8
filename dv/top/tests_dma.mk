# Top-level DMA tests (dv/top/top_test_dma*.svh): the host programs the DMA through the slave
# port, the unit bench's register map and the C++ DMA model (dv/dma, dv/model/dma_*) check
# every completion entry, event and destination byte. The test bench reads the DMA unit's
# boundary through top_dma_if.
TOP_TB_SRCS += -Idv/dma dv/top/top_dma_if.sv
$(TOP_BUILD)/p0/sim/Vtb_top $(TOP_BUILD)/p1/sim/Vtb_top: $(wildcard dv/dma/*.svh) \
  dv/top/top_dma_if.sv

# DMA traffic beside the cores (default programs) and the host's scratchpad traffic, every
# channel and direction, fabric errors, the host interrupt path.
$(eval $(call top_test,dma,0,+test=dma +seed=81 +cycles=800000))
$(eval $(call top_test,dma_bm,1,+test=dma +seed=82 +cycles=800000))

# The DMA measurement (requirements, Performance targets): a 64 KiB 2D copy from the fabric
# into the scratchpad with 120 fabric-cycle memory latency, at least 3.5 words written per
# core cycle; the scratchpad-to-fabric figure beside it. `make perf_top_dma` prints the
# figure lines; the test fails when the target is missed.
$(eval $(call top_test,dma_perf,0,+test=dma_perf +seed=83 +cycles=800000))
$(eval $(call top_test,dma_perf_bm,1,+test=dma_perf +seed=84 +cycles=800000))

.PHONY: perf_top_dma
perf_top_dma: FORCE
	@mkdir -p $(TOP_BUILD)/run/dma_perf
	@$(MAKE) --no-print-directory test_top_dma_perf > $(TOP_BUILD)/run/dma_perf/perf.log 2>&1; \
	  rc=$$?; grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/dma_perf/perf.log; exit $$rc
