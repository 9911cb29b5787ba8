# Top-level tests of the event unit and the interrupt controller (dl_event, doc/event.rst),
# included by dv/top/unit.mk. The test bench's probe of the unit's ports (top_unit_probe.svh)
# is built where dl_cluster instantiates u_event; the unit's sources are prerequisites of the
# test bench.
TOP_HAS_EVENT := $(shell grep -qsE '^ *. u_event .$$' rtl/top/dl_cluster.sv && echo 1)
TOP_TB_SRCS   += $(if $(TOP_HAS_EVENT),+define+TOP_HAS_EVENT)
$(TOP_BUILD)/p0/sim/Vtb_top $(TOP_BUILD)/p1/sim/Vtb_top: $(wildcard rtl/event/*.sv rtl/event/*.f) \
  rtl/top/dl_cluster.sv
