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

# A DMA completion event wakes a core: core 0 runs top_dma_event.S (it pushes a descriptor and
# sleeps on its event wait), the other cores top_prog.S; Spike runs the reference build of the
# routine. Needs the event unit: expected to fail until dl_event is in the cluster.
top_dma_event_srcs = $(TOP_CASES)/top_dma_event.S \
  $(wordlist 2,$(words $(TOP_CORES_$1)),$(call top_all,top_prog.S,$1))
$(call top_prog_set,dma_event,0,$(call top_dma_event_srcs,0),,-DTOP_SPIKE_REF)
$(call top_prog_set,dma_event,1,$(call top_dma_event_srcs,1),-DTOP_BOARD_MGMT,-DTOP_SPIKE_REF)
$(eval $(call top_test,dma_event,0,+test=dma_event +seed=85 +cycles=400000,dma_event))
$(eval $(call top_test,dma_event_bm,1,+test=dma_event +seed=86 +cycles=400000,dma_event))
XFAIL += top_dma_event top_dma_event_bm

.PHONY: perf_top_dma
perf_top_dma: FORCE
	@mkdir -p $(TOP_BUILD)/run/dma_perf
	@$(MAKE) --no-print-directory test_top_dma_perf > $(TOP_BUILD)/run/dma_perf/perf.log 2>&1; \
	  rc=$$?; grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/dma_perf/perf.log; exit $$rc
