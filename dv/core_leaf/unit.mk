# Core leaf units (dl_core_rvc_expand, _decoder, _alu, _branch, _mul, _div, _pmp): lint tops and
# self-checking unit tests. Each test builds in $(BUILD)/core_leaf/<test>/ with Verilator --binary
# and compares the unit against a model in the test bench written from the ISA specifications.

CORE_LEAF_UNITS := rvc_expand decoder alu branch mul div pmp
CORE_LEAF_PKGS  := rtl/pkg/dl_pkg.sv rtl/core/dl_core_pkg.sv
CORE_LEAF_DV    := dv/core_leaf
CORE_LEAF_BUILD := $(BUILD)/core_leaf

# Lint tops: one wrapper per unit.
LINT_UNIT_TOPS += $(foreach u,$(CORE_LEAF_UNITS),dl_core_$u_lint)
# Common cells a unit instantiates (the ALU's leading-zero counter).
CORE_LEAF_CELLS_alu := rtl/common/dl_lzc.sv
core_leaf_rtl = $(CORE_LEAF_PKGS) $(CORE_LEAF_CELLS_$1) rtl/core/dl_core_$1.sv
$(foreach u,$(CORE_LEAF_UNITS),$(eval LINT_FILES_dl_core_$u_lint := $(call core_leaf_rtl,$u)))

# Tests: core_leaf_<unit>, top module tb_core_leaf_<unit> in dv/core_leaf/tb_core_leaf_<unit>.sv,
# with the unit's model (a class in dv/core_leaf/, or C++ over DPI) and the leaf test utilities.
TESTS += $(foreach u,$(CORE_LEAF_UNITS),core_leaf_$u)

core_leaf_sources = $(call core_leaf_rtl,$1) +incdir+$(CORE_LEAF_DV) \
                    $(wildcard $(CORE_LEAF_DV)/$1_model.cc) $(CORE_LEAF_DV)/tb_core_leaf_$1.sv

define core_leaf_test_rule
test_core_leaf_$1:
	@mkdir -p $(CORE_LEAF_BUILD)/$1
	$$(call vl_binary_test,$(CORE_LEAF_BUILD)/$1,tb_core_leaf_$1,$(call core_leaf_sources,$1),)
endef
$(foreach u,$(CORE_LEAF_UNITS),$(eval $(call core_leaf_test_rule,$u)))
