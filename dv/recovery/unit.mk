# Rapid recovery unit (rtl/recovery): lint top.
LINT_UNIT_TOPS += dl_recovery_lint
LINT_FILES_dl_recovery_lint := rtl/hmr/hmr.f rtl/recovery/recovery.f

# Directed test of dl_recovery alone at both presets (tb_recovery: backup report, data port and
# register port driven by the bench; group slot 0).
REC_BUILD    := $(BUILD)/recovery
REC_TB_SRCS  := -f rtl/hmr/hmr.f -f rtl/recovery/recovery.f -Idv/common \
                dv/common/dl_common_tb_pkg.sv dv/recovery/tb_recovery.sv

TESTS += recovery_directed recovery_directed_bm

test_recovery_directed:
	$(call vl_binary_test,$(REC_BUILD)/directed_p0,tb_recovery,-GPreset=0 $(REC_TB_SRCS),)

test_recovery_directed_bm:
	$(call vl_binary_test,$(REC_BUILD)/directed_p1,tb_recovery,-GPreset=1 $(REC_TB_SRCS),)

# Directed test of the split-lock exit where it meets the recovery unit (dl_hmr_splitlock alone,
# group slot 0's triple; the recovery unit's busy and release driven by the bench).
REC_EXIT_SRCS := -f rtl/hmr/hmr.f -Idv/common dv/common/dl_common_tb_pkg.sv \
                 dv/recovery/tb_recovery_exit.sv

TESTS += recovery_exit recovery_exit_bm

test_recovery_exit:
	$(call vl_binary_test,$(REC_BUILD)/exit_p0,tb_recovery_exit,-GPreset=0 $(REC_EXIT_SRCS),)

test_recovery_exit_bm:
	$(call vl_binary_test,$(REC_BUILD)/exit_p1,tb_recovery_exit,-GPreset=1 $(REC_EXIT_SRCS),)
