-f rtl/debug/debug.f
-Idv/common
-Idv/agents/apb
-Idv/model
-Idv/debug_unit
dv/common/dl_common_tb_pkg.sv
dv/agents/apb/dl_apb_if.sv
dv/agents/apb/dl_apb_agent_pkg.sv
dv/debug_unit/du_if.sv
dv/debug_unit/du_tb_pkg.sv
dv/debug_unit/tb_debug_unit.sv
