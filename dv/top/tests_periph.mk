# Top-level tests of the cores' own accesses to the cluster's registers and interrupt sources
# (included by dv/top/unit.mk, with its top_test and top_prog_set rules).

# top_irq_spike: software, timer and external interrupts that every independent core raises
# itself and takes at an instruction the program fixes (top_irq_spike.S), compared with Spike's
# commit trace including the interrupt entries, handlers and returns; the sources' accesses
# are compared with the unit models by the unit monitor. Spike runs the reference build on the
# platform of top_irq_spike.dts (its CLINT, a PLIC and a UART): top_prog_rules reads the
# platform from TOP_DTS_<preset> when it is called, so it is set for this set's rules only.
TOP_IRQ_DTS_SAVE_0 := $(TOP_DTS_0)
TOP_IRQ_DTS_SAVE_1 := $(TOP_DTS_1)
TOP_DTS_0 := $(TOP_CASES)/top_irq_spike.dts
TOP_DTS_1 := $(TOP_CASES)/top_irq_spike_bm.dts
$(foreach p,0 1,$(call top_prog_set,irq_spike,$p,$(call top_all,top_irq_spike.S,$p),, \
  -DTOP_SPIKE_REF))
TOP_DTS_0 := $(TOP_IRQ_DTS_SAVE_0)
TOP_DTS_1 := $(TOP_IRQ_DTS_SAVE_1)
$(eval $(call top_test,irq_spike,0,+test=irq_spike +seed=111 +cycles=400000,irq_spike))
$(eval $(call top_test,irq_spike_bm,1,+test=irq_spike +seed=112 +cycles=400000,irq_spike))

# top_periph_write: every core writes registers of cluster control, the redundancy, recovery
# and fabric pages and its own blocks of the alias page (word, halfword and byte stores) and
# reads them back (top_periph_write.c); every committed store to a page the cluster model holds
# is applied to the model, the unit pages' accesses are compared by the unit monitor, and the
# host reads every register at the end.
$(foreach p,0 1,$(call top_prog_set,periph_write,$p,$(call top_all,top_periph_write.c,$p), \
  $(TOP_UNIT_CFLAGS_$p),-DTOP_SPIKE_REF))
$(eval $(call top_test,periph_write,0,+test=periph_write +seed=113 +cycles=400000,periph_write))
$(eval $(call top_test,periph_write_bm,1,+test=periph_write +seed=114 \
  +cycles=400000,periph_write))

# top_driver: the register driver of sw/ compiled into every core's program (top_driver.c) and
# run on the cluster's own registers through the core view; checked as top_periph_write, with
# one descriptor per core pushed by the host before boot and popped through the driver.
TOP_DRIVER_FLAGS := -Isw -fno-reorder-functions -fno-reorder-blocks-and-partition
TOP_DRIVER_CFLAGS_0 := $(TOP_UNIT_CFLAGS_0) $(TOP_DRIVER_FLAGS) -DNUM_CLASSES=4 -DNUM_QUEUES=8
TOP_DRIVER_CFLAGS_1 := $(TOP_UNIT_CFLAGS_1) $(TOP_DRIVER_FLAGS) -DNUM_CLASSES=2 -DNUM_QUEUES=2
TOP_PROG_DEPS += sw/dl_cluster.c sw/dl_cluster.h sw/dl_cluster_regs.h
$(foreach p,0 1,$(call top_prog_set,driver,$p,$(call top_all,top_driver.c,$p), \
  $(TOP_DRIVER_CFLAGS_$p),-DTOP_SPIKE_REF))
$(eval $(call top_test,driver,0,+test=driver +seed=115 +cycles=400000 +periph_push=1,driver))
$(eval $(call top_test,driver_bm,1,+test=driver +seed=116 +cycles=400000 +periph_push=1,driver))

# top_wq_pop: the work-queue dispatcher's pop rate, every core issuing try-pops back to back
# (top_wq_pop.S, POPS_N of them) into queues filled before boot; `make perf_wq_pop` prints its
# figures (pops per core cycle; pops in the cycles with a waiting pop).
$(call top_prog_set,wq_pop,0,$(call top_all,top_wq_pop.S,0),-DPOPS_N=40,-DTOP_SPIKE_REF)
$(call top_prog_set,wq_pop,1,$(call top_all,top_wq_pop.S,1),-DPOPS_N=2,-DTOP_SPIKE_REF)
$(eval $(call top_test,wq_pop,0,+test=wq_pop +seed=117 +cycles=400000 +pops_per_core=40,wq_pop))
$(eval $(call top_test,wq_pop_bm,1,+test=wq_pop +seed=118 +cycles=400000 \
  +pops_per_core=2,wq_pop))

# top_irq_bits: cluster control's host interrupt bits from the slave port, cores idle and no
# source active: IRQ_SET and IRQ_ENABLE above the five sources of the registers document set
# nothing, IRQ_SET all ones reads 0x1F, irq_host_o sampled every core cycle follows status AND
# enable of the defined bits (rise, RW1C clear, disable); then the default programs run.
$(eval $(call top_test,irq_bits,0,+test=irq_bits +seed=119 +cycles=400000))
$(eval $(call top_test,irq_bits_bm,1,+test=irq_bits +seed=120 +cycles=400000))

.PHONY: perf_wq_pop
perf_wq_pop: FORCE
	@mkdir -p $(TOP_BUILD)/run/wq_pop
	@$(MAKE) --no-print-directory test_top_wq_pop > $(TOP_BUILD)/run/wq_pop/perf.log 2>&1; \
	  rc=$$?; grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/wq_pop/perf.log; exit $$rc
