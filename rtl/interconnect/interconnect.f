-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/interconnect/dl_spm_arb.sv
rtl/interconnect/dl_spm_bank.sv
rtl/interconnect/dl_spm_counters.sv
rtl/interconnect/dl_spm_port_gnt.sv
rtl/interconnect/dl_spm.sv
rtl/interconnect/dl_spm_range_gate.sv
rtl/interconnect/dl_data_router.sv
rtl/interconnect/dl_periph_xbar.sv
