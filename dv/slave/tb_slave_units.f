-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/interconnect/dl_spm_range_gate.sv
rtl/interconnect/dl_data_router.sv
rtl/interconnect/dl_periph_xbar.sv
rtl/top/dl_cluster_ctrl.sv
-Idv/common
-Idv/slave
dv/common/dl_common_tb_pkg.sv
dv/slave/rt_if.sv
dv/slave/rt_tb_pkg.sv
dv/slave/tb_data_router.sv
dv/slave/xb_if.sv
dv/slave/xb_tb_pkg.sv
dv/slave/tb_periph_xbar.sv
dv/slave/cc_if.sv
dv/slave/cc_tb_pkg.sv
dv/slave/tb_cluster_ctrl.sv
dv/slave/tb_slave_units.sv
