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
# the same with the host aborting a channel at a random point after a quarter of the pushes
$(eval $(call top_test,dma_abort,0,+test=dma_abort +seed=88 +cycles=800000))
$(eval $(call top_test,dma_abort_bm,1,+test=dma_abort +seed=89 +cycles=800000))
# a cluster reset while descriptors are in flight, then the cores and the DMA again
$(eval $(call top_test,dma_reset,0,+test=dma_reset +seed=90 +cycles=800000))
$(eval $(call top_test,dma_reset_bm,1,+test=dma_reset +seed=91 +cycles=800000))

# The DMA measurement (requirements, Performance targets): a 64 KiB 2D copy from the fabric
# into the scratchpad with 120 fabric-cycle memory latency, at least 3.5 words written per
# core cycle; the scratchpad-to-fabric figure beside it, for beat-aligned source rows
# (top_dma_perf) and for source rows 3 bytes past a beat boundary (top_dma_perf_unaligned).
# `make perf_top_dma` runs both and prints their figure lines; a test fails when the target is
# missed.
$(eval $(call top_test,dma_perf,0,+test=dma_perf +seed=83 +cycles=800000))
$(eval $(call top_test,dma_perf_bm,1,+test=dma_perf +seed=84 +cycles=800000))
# the same copy with every source row 3 bytes past a beat boundary (one short burst per row)
$(eval $(call top_test,dma_perf_unaligned,0,+test=dma_perf_unaligned +seed=87 +cycles=800000))

# A DMA completion event wakes a core: core 0 runs top_dma_event.S (it pushes a descriptor and
# sleeps on its event wait), the other cores top_prog.S; Spike runs the reference build of the
# routine.
top_dma_event_srcs = $(TOP_CASES)/top_dma_event.S \
  $(wordlist 2,$(words $(TOP_CORES_$1)),$(call top_all,top_prog.S,$1))
$(call top_prog_set,dma_event,0,$(call top_dma_event_srcs,0),,-DTOP_SPIKE_REF)
$(call top_prog_set,dma_event,1,$(call top_dma_event_srcs,1),-DTOP_BOARD_MGMT,-DTOP_SPIKE_REF)
$(eval $(call top_test,dma_event,0,+test=dma_event +seed=85 +cycles=400000,dma_event))
$(eval $(call top_test,dma_event_bm,1,+test=dma_event +seed=86 +cycles=400000,dma_event))

.PHONY: perf_top_dma
perf_top_dma: FORCE
	@rc=0; for t in dma_perf dma_perf_unaligned; do \
	  mkdir -p $(TOP_BUILD)/run/$$t; \
	  $(MAKE) --no-print-directory test_top_$$t > $(TOP_BUILD)/run/$$t/perf.log 2>&1 || rc=1; \
	  echo "$$t:"; grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/$$t/perf.log || rc=1; \
	done; exit $$rc
