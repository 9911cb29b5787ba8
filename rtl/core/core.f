rtl/core/dl_core_pkg.sv
rtl/core/dl_core_backend_pkg.sv
rtl/core/dl_core_late_sel.sv
rtl/core/dl_core_late_gate.sv
rtl/core/dl_core_rvc_expand.sv
rtl/core/dl_core_btb.sv
rtl/core/dl_core_bht.sv
rtl/core/dl_core_ras.sv
rtl/core/dl_core_bpred.sv
rtl/core/dl_core_fetch.sv
rtl/core/dl_core_align.sv
rtl/core/dl_core_frontend.sv
rtl/core/dl_core_decoder.sv
rtl/core/dl_core_alu.sv
rtl/core/dl_core_branch.sv
rtl/core/dl_core_mul.sv
rtl/core/dl_core_div.sv
rtl/core/dl_core_pmp.sv
rtl/core/dl_core_regfile.sv
rtl/core/dl_core_issue.sv
rtl/core/dl_core_ex.sv
rtl/core/dl_core_lsu.sv
rtl/core/dl_core_wb.sv
rtl/core/dl_core_csr.sv
rtl/core/dl_core_debug.sv
rtl/core/dl_core_trigger.sv
rtl/core/dl_core.sv
