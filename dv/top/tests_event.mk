# Top-level tests of the event unit and the interrupt controller (dl_event, doc/event.rst),
# included by dv/top/unit.mk. The test bench's probe of the unit's ports (top_unit_probe.svh)
# is built where dl_cluster instantiates u_event; the unit's sources are prerequisites of the
# test bench.
TOP_HAS_EVENT := $(shell grep -qsE '^ *. u_event .$$' rtl/top/dl_cluster.sv && echo 1)
TOP_TB_SRCS   += $(if $(TOP_HAS_EVENT),+define+TOP_HAS_EVENT)
$(TOP_BUILD)/p0/sim/Vtb_top $(TOP_BUILD)/p1/sim/Vtb_top: $(wildcard rtl/event/*.sv rtl/event/*.f) \
  rtl/top/dl_cluster.sv

# Programs of the unit tests: a C source whose unit part (tb_unit_begin .. tb_unit_end) Spike
# does not run (reference build TOP_SPIKE_REF), ending with top_prog.S's workload
# (top_unit_prog.S). Shared with tests_wq.mk.
TOP_UNIT_CFLAGS_0 := $(TOP_CFLAGS) -fno-toplevel-reorder -DNUM_CORES=6 \
                     $(TOP_CASES)/top_unit_prog.S
TOP_UNIT_CFLAGS_1 := $(TOP_CFLAGS) -fno-toplevel-reorder -DNUM_CORES=3 -DTOP_BOARD_MGMT \
                     $(TOP_CASES)/top_unit_prog.S
TOP_PROG_DEPS += $(TOP_CASES)/top_unit.h $(TOP_CASES)/top_unit_prog.S

# top_event: barriers (all cores sleeping and waking, a non-participant's access fault), event
# masks and wait-for-event, software events from cores and host, claim and complete from every
# core at once, nested interrupts, timer and software interrupts, register writes through the
# alias page, asynchronous interrupt lines; every unit access and core interrupt input compared
# with the unit models cycle by cycle.
$(foreach p,0 1,$(call top_prog_set,event,$p,$(call top_all,top_event.c,$p), \
  $(TOP_UNIT_CFLAGS_$p),-DTOP_SPIKE_REF))
$(eval $(call top_test,event,0,+test=event +seed=81 +cycles=400000,event))
$(eval $(call top_test,event_bm,1,+test=event +seed=82 +cycles=400000,event))
# top_event_irq: phase 3 alone (interrupt controller, timer, software interrupts, nesting, WFI),
# no blocking read
$(eval $(call top_test,event_irq,0,+test=event +seed=83 +cycles=400000 +ev_mode=irq,event))
$(eval $(call top_test,event_irq_bm,1,+test=event +seed=84 +cycles=400000 +ev_mode=irq,event))
# top_event_group: pair 0 formed before boot takes the interrupts of its main core's target;
# what is addressed to the helper (a line, MSIP) stays pending
$(eval $(call top_test,event_group,0,+test=event_group +seed=87 +cycles=400000,event))
$(eval $(call top_test,event_group_bm,1,+test=event_group +seed=88 +cycles=400000,event))
# top_event_reset: phase 3 with interrupt traffic, reset in the middle of it, then top_event_irq
$(eval $(call top_test,event_reset,0,+test=event +seed=85 +cycles=500000 +ev_mode=irq \
  +ev_reset=1,event))
$(eval $(call top_test,event_reset_bm,1,+test=event +seed=86 +cycles=500000 +ev_mode=irq \
  +ev_reset=1,event))

# The event unit's latencies (event-unit document, Latencies; Barriers, release latency): runs
# top_event_irq (interrupt pin to the core's external input) and top_event (that latency and
# barrier completion to the last sleeper's first fetch) and prints their figure lines; fails
# where either fails.
.PHONY: perf_top_event
perf_top_event: FORCE
	@mkdir -p $(TOP_BUILD)/run/event $(TOP_BUILD)/run/event_irq
	@$(MAKE) --no-print-directory test_top_event_irq > $(TOP_BUILD)/run/event_irq/perf.log 2>&1; \
	  rc1=$$?; grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/event_irq/perf.log; \
	  $(MAKE) --no-print-directory test_top_event > $(TOP_BUILD)/run/event/perf.log 2>&1; \
	  rc2=$$?; grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/event/perf.log; \
	  test $$rc1 -eq 0 && test $$rc2 -eq 0
