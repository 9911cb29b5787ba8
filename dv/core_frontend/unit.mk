# dl_core_frontend: lint top and unit tests. One Verilator build per preset in
# $(BUILD)/core_frontend/p<Preset>/; each test runs it with its own knobs and seed.

CORE_FE_RTL  := rtl/pkg/dl_pkg.sv rtl/core/dl_core_pkg.sv rtl/core/dl_core_late_sel.sv \
                rtl/core/dl_core_late_gate.sv \
                rtl/core/dl_core_rvc_expand.sv \
                rtl/core/dl_core_btb.sv rtl/core/dl_core_bht.sv rtl/core/dl_core_ras.sv \
                rtl/core/dl_core_bpred.sv rtl/core/dl_core_fetch.sv rtl/core/dl_core_align.sv \
                rtl/core/dl_core_frontend.sv
CORE_FE_DV   := dv/core_frontend
CORE_FE_TB   := dv/common/dl_common_tb_pkg.sv $(CORE_FE_DV)/fe_if.sv $(CORE_FE_DV)/fe_tb_pkg.sv \
                $(CORE_FE_DV)/tb_core_frontend.sv
CORE_FE_DEPS := $(CORE_FE_RTL) $(CORE_FE_TB) $(wildcard $(CORE_FE_DV)/*.svh)

LINT_UNIT_TOPS += dl_core_frontend_lint
LINT_FILES_dl_core_frontend_lint := $(CORE_FE_RTL)

# test name: preset, plusargs
CORE_FE_TESTS := seq seq_s2 seq_bm pred pred_s2 pred_bm pred_loop throughput
CORE_FE_P_seq        := 0
CORE_FE_ARGS_seq     := +seed=1
CORE_FE_P_seq_s2     := 0
CORE_FE_ARGS_seq_s2  := +seed=2 +ready_pct=40 +miss_pct=30 +err_block_pct=5
CORE_FE_P_seq_bm     := 1
CORE_FE_ARGS_seq_bm  := +seed=3
CORE_FE_P_pred       := 0
CORE_FE_ARGS_pred    := +seed=4 +branches +err_block_pct=2 +redirect_ppm=1000
CORE_FE_P_pred_s2    := 0
CORE_FE_ARGS_pred_s2 := +seed=5 +branches +ready_pct=50 +miss_pct=20 +site_pct=25
CORE_FE_P_pred_bm    := 1
CORE_FE_ARGS_pred_bm := +seed=6 +branches +region_bytes=1024
# a program whose working set fits the BTB, with biased branches and 16-bit code (the same
# instruction boundaries on every path): the predictors must learn it
CORE_FE_P_pred_loop    := 0
CORE_FE_ARGS_pred_loop := +seed=8 +branches +biased +rvc32_pct=0 +region_bytes=256 +clear_ppm=0 \
                          +redirect_ppm=0 +bogus_ppm=0 +err_block_pct=0 +hold_ppm=0 \
                          +max_mispredict_pct=5
# straight-line 32-bit code, no stall anywhere: two instructions every cycle
CORE_FE_P_throughput    := 0
CORE_FE_ARGS_throughput := +seed=7 +rvc32_pct=100 +ready_pct=100 +miss_pct=0 \
                           +err_block_pct=0 +issue2_pct=100 +issue0_pct=0 +redirect_ppm=0 \
                           +hold_ppm=0 +clear_ppm=0 +low_addr_pct=0 +wrap_addr_pct=0 \
                           +min_ipc_x100=195

TESTS += $(addprefix core_frontend_,$(CORE_FE_TESTS))

$(BUILD)/core_frontend/p%/Vtb_core_frontend: $(CORE_FE_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(@D) --top-module tb_core_frontend \
	  -GPreset=$* -I$(CORE_FE_DV) -Idv/common $(CORE_FE_RTL) $(CORE_FE_TB) -o Vtb_core_frontend

# `make test` runs every test in its own make: the build of a preset's binary is serialized by a
# lock, and the make inside the lock finds it up to date once another test has built it.
$(foreach p,0 1,$(eval $(call test_bench,core_frontend_p$p,$(BUILD)/core_frontend/p$p.lock, \
  $(BUILD)/core_frontend/p$p/Vtb_core_frontend,core_frontend_%)))
define core_fe_test_rule
test_core_frontend_$1:
	@mkdir -p $(BUILD)/core_frontend
	flock $(BUILD)/core_frontend/p$(CORE_FE_P_$1).lock $(MAKE) --no-print-directory \
	  $(BUILD)/core_frontend/p$(CORE_FE_P_$1)/Vtb_core_frontend
	$(BUILD)/core_frontend/p$(CORE_FE_P_$1)/Vtb_core_frontend $(VRUNFLAGS) \
	  +test=core_frontend_$1 $(CORE_FE_ARGS_$1)
endef
$(foreach t,$(CORE_FE_TESTS),$(eval $(call core_fe_test_rule,$t)))
