# Top-level tests of the work-queue dispatcher (dl_wq, doc/wq.rst) and the slave port's push
# path (doc/fabric_slave.rst), included by dv/top/unit.mk. The test bench's probe of the unit's
# ports (top_unit_probe.svh) is built where dl_cluster instantiates u_wq; the unit's sources
# are prerequisites of the test bench.
TOP_HAS_WQ  := $(shell grep -qsE '^ *. u_wq .$$' rtl/top/dl_cluster.sv && echo 1)
TOP_TB_SRCS += $(if $(TOP_HAS_WQ),+define+TOP_HAS_WQ)
$(TOP_BUILD)/p0/sim/Vtb_top $(TOP_BUILD)/p1/sim/Vtb_top: $(wildcard rtl/wq/*.sv rtl/wq/*.f) \
  $(wildcard rtl/fabric/*.sv)

# top_wq: a descriptor agent on the push page (bursts with back-pressure, incomplete strobes,
# absent and disabled queues, overflow: SLVERR, sticky flag, host interrupt), every core
# popping with blocking pops (sleeping while the host pushes), try-pops and directed try-pops;
# classes, weights, affinity, watermarks; every pop's descriptor predicted by the work-queue
# model; every stored descriptor popped once. top_wq_reset resets the cluster under that
# traffic. top_wq_shares measures the weighted round-robin shares and class 0's priority.
TOP_WQ_CFLAGS_0 := $(TOP_UNIT_CFLAGS_0) -DNUM_QUEUES=8
TOP_WQ_CFLAGS_1 := $(TOP_UNIT_CFLAGS_1) -DNUM_QUEUES=2
$(foreach p,0 1,$(call top_prog_set,wq,$p,$(call top_all,top_wq.c,$p), \
  $(TOP_WQ_CFLAGS_$p),-DTOP_SPIKE_REF))
$(eval $(call top_test,wq,0,+test=wq +seed=91 +cycles=600000,wq))
$(eval $(call top_test,wq_bm,1,+test=wq +seed=92 +cycles=600000,wq))
# top_wq_try: the same traffic with try-pops only (TRYPOP, directed QTRYPOP): no core parks
$(eval $(call top_test,wq_try,0,+test=wq +seed=97 +cycles=600000 +wq_mode=try,wq))
$(eval $(call top_test,wq_try_bm,1,+test=wq +seed=98 +cycles=600000 +wq_mode=try,wq))
# top_wq_room: try-pops only, and no queue ever full (no overflow): the pops' descriptors and
# registers, the push path, classes and affinity without the full-queue case
$(eval $(call top_test,wq_room,0,+test=wq +seed=99 +cycles=600000 +wq_mode=try +wq_room=1,wq))
$(eval $(call top_test,wq_room_bm,1,+test=wq +seed=100 +cycles=600000 +wq_mode=try \
  +wq_room=1,wq))
$(eval $(call top_test,wq_reset,0,+test=wq +seed=93 +cycles=900000 +reset_pops=150,wq))
$(eval $(call top_test,wq_reset_bm,1,+test=wq +seed=94 +cycles=900000 +reset_pops=60,wq))
# top_wq_group: pair 0 pops as its main core (the helper's affinity bit is not a logical core's)
$(eval $(call top_test,wq_group,0,+test=wq_group +seed=101 +cycles=600000,wq))
$(eval $(call top_test,wq_group_bm,1,+test=wq_group +seed=102 +cycles=600000,wq))
$(eval $(call top_test,wq_shares,0,+test=wq +seed=95 +cycles=600000 +wq_mode=shares,wq))
$(eval $(call top_test,wq_shares_bm,1,+test=wq +seed=96 +cycles=600000 +wq_mode=shares,wq))

# Push and pop throughput (work-queue document; the push port's one beat per core cycle):
# runs top_wq_shares and prints its figure lines; fails where top_wq_shares fails.
.PHONY: perf_top_wq
perf_top_wq: FORCE
	@mkdir -p $(TOP_BUILD)/run/wq_shares
	@$(MAKE) --no-print-directory test_top_wq_shares > $(TOP_BUILD)/run/wq_shares/perf.log 2>&1; \
	  rc=$$?; grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/wq_shares/perf.log; exit $$rc
