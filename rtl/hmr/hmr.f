-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/hmr/dl_hmr_pkg.sv
rtl/hmr/dl_hmr_voter.sv
rtl/hmr/dl_hmr_checker.sv
rtl/hmr/dl_hmr_req_gate.sv
rtl/hmr/dl_hmr_hold_gate.sv
rtl/hmr/dl_hmr_fanout.sv
rtl/hmr/dl_hmr_fault_log.sv
rtl/hmr/dl_hmr_regs.sv
rtl/hmr/dl_hmr_pair.sv
rtl/hmr/dl_hmr_triple.sv
rtl/hmr/dl_hmr_splitlock.sv
rtl/hmr/dl_hmr_slot_out.sv
rtl/hmr/dl_hmr_core_state.sv
rtl/hmr/dl_hmr.sv
