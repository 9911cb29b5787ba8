-f rtl/fabric/fabric_slv.f
-f rtl/common/tech_models.f
rtl/interconnect/dl_spm_arb.sv
rtl/interconnect/dl_spm_bank.sv
rtl/interconnect/dl_spm_counters.sv
rtl/interconnect/dl_spm_port_gnt.sv
rtl/interconnect/dl_spm.sv
-Idv/common
-Idv/agents/axi_master
-Idv/slave
dv/common/dl_common_tb_pkg.sv
dv/agents/axi/dl_axi_if.sv
dv/agents/axi_master/dl_axi_master_pkg.sv
dv/agents/axi_master/dl_axi_master_bridge.sv
dv/slave/slv_core_if.sv
dv/slave/slv_tb_pkg.sv
dv/slave/tb_slave_port.sv
