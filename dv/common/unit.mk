# Tests and lint tops of the common cells (rtl/common). Each test is one Verilator --binary test
# bench, dv/common/dl_<cell>_tb.sv, built in $(BUILD)/common/<cell>/.
COMMON_RTL ?= -f rtl/common/common.f
COMMON_TB_FILES = -f rtl/pkg/pkg.f $(COMMON_RTL) -f rtl/common/tech_models.f -Idv/common \
                  dv/common/dl_common_tb_pkg.sv

COMMON_TESTS := fifo_sync fifo_async secded rr_arb spill_reg lzc onehot_to_bin credit_counter \
  rst_sync sync clock_gate cdc_handshake ram_1p ram_1r1w reg_rsp
TESTS += $(addprefix common_,$(COMMON_TESTS))

# Benches that a test bench instantiates besides its top.
COMMON_BENCH_fifo_sync      := dv/common/dl_fifo_sync_bench.sv
COMMON_BENCH_fifo_async     := dv/common/dl_fifo_async_bench.sv
COMMON_BENCH_cdc_handshake  := dv/common/dl_cdc_handshake_bench.sv
COMMON_BENCH_rr_arb         := dv/common/dl_rr_arb_bench.sv
COMMON_BENCH_spill_reg      := dv/common/dl_spill_reg_bench.sv
COMMON_BENCH_lzc            := dv/common/dl_lzc_bench.sv
COMMON_BENCH_credit_counter := dv/common/dl_credit_counter_bench.sv
COMMON_BENCH_reg_rsp        := dv/common/dl_reg_rsp_bench.sv
COMMON_BENCH_ram_1p         := dv/common/dl_ram_1p_bench.sv
COMMON_BENCH_ram_1r1w       := dv/common/dl_ram_1r1w_bench.sv

$(addprefix test_common_,$(COMMON_TESTS)): test_common_%:
	$(call vl_binary_test,$(BUILD)/common/$*,dl_$*_tb,$(COMMON_TB_FILES) \
	  $(COMMON_BENCH_$*) dv/common/dl_$*_tb.sv)

LINT_TOPS += dl_common_lint
LINT_FILES_dl_common_lint := rtl/pkg/pkg.f rtl/common/common.f rtl/common/tech_models.f
