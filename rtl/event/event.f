-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/event/dl_event_pkg.sv
rtl/event/dl_event_timer.sv
rtl/event/dl_event_rsp.sv
rtl/event/dl_event_page.sv
rtl/event/dl_event_plic_tree.sv
rtl/event/dl_event_plic.sv
rtl/event/dl_event.sv
