# Top-level tests of the work-queue dispatcher (dl_wq, doc/wq.rst) and the slave port's push
# path (doc/fabric_slave.rst), included by dv/top/unit.mk. The test bench's probe of the unit's
# ports (top_unit_probe.svh) is built where dl_cluster instantiates u_wq; the unit's sources
# are prerequisites of the test bench.
TOP_HAS_WQ  := $(shell grep -qsE '^ *. u_wq .$$' rtl/top/dl_cluster.sv && echo 1)
TOP_TB_SRCS += $(if $(TOP_HAS_WQ),+define+TOP_HAS_WQ)
$(TOP_BUILD)/p0/sim/Vtb_top $(TOP_BUILD)/p1/sim/Vtb_top: $(wildcard rtl/wq/*.sv rtl/wq/*.f) \
  $(wildcard rtl/fabric/*.sv)
