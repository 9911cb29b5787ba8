# Redundancy unit (rtl/hmr): lint top.
LINT_UNIT_TOPS += dl_hmr_lint
LINT_FILES_dl_hmr_lint := rtl/hmr/hmr.f

# Directed test of the mode requests and split-lock state machines of dl_hmr alone, at both
# presets (tb_hmr_splitlock: cores as bundle drivers, a recovery stub answering lock requests).
HMR_BUILD := $(BUILD)/hmr
HMR_TB_SRCS := -f rtl/hmr/hmr.f -f rtl/common/tech_models.f -Idv/common dv/common/dl_common_tb_pkg.sv dv/hmr/tb_hmr_splitlock.sv

TESTS += hmr_splitlock hmr_splitlock_bm

test_hmr_splitlock:
	$(call vl_binary_test,$(HMR_BUILD)/splitlock_p0,tb_hmr_splitlock,-GPreset=0 $(HMR_TB_SRCS),)

test_hmr_splitlock_bm:
	$(call vl_binary_test,$(HMR_BUILD)/splitlock_p1,tb_hmr_splitlock,-GPreset=1 $(HMR_TB_SRCS),)
