-f rtl/event/event.f
-Idv/common
-Idv/event_unit
dv/common/dl_common_tb_pkg.sv
dv/event_unit/ev_if.sv
dv/event_unit/ev_tb_pkg.sv
dv/event_unit/tb_event_unit.sv
