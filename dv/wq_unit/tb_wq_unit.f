-f rtl/wq/wq.f
-f rtl/common/tech_models.f
-Idv/common
-Idv/wq_unit
dv/common/dl_common_tb_pkg.sv
dv/wq_unit/wq_if.sv
dv/wq_unit/wq_tb_pkg.sv
dv/wq_unit/tb_wq_unit.sv
