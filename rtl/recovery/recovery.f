// Rapid recovery unit: dl_recovery and its submodules. Read after rtl/pkg/pkg.f,
// rtl/common/common.f and the redundancy unit's package (rtl/hmr/hmr.f), so that rtl/dl_cluster.f
// can nest this list without declaring the packages twice.
rtl/recovery/dl_recovery_pkg.sv
rtl/recovery/dl_recovery_backup.sv
rtl/recovery/dl_recovery_cancel_gate.sv
rtl/recovery/dl_recovery_release_gate.sv
rtl/recovery/dl_recovery_replay.sv
rtl/recovery/dl_recovery_ctrl.sv
rtl/recovery/dl_recovery_regs.sv
rtl/recovery/dl_recovery.sv
