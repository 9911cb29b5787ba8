-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/debug/dl_debug_pkg.sv
rtl/debug/dl_debug_apb.sv
rtl/debug/dl_debug_regs.sv
rtl/debug/dl_debug_cmd.sv
rtl/debug/dl_debug_bus.sv
rtl/debug/dl_debug_spm_merge.sv
rtl/debug/dl_debug.sv
