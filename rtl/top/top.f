rtl/top/dl_cluster_ctrl.sv
rtl/top/dl_slot_clock.sv
rtl/top/dl_slot_ctrl.sv
rtl/top/dl_cluster.sv
