# Shared definitions (rtl/pkg): the test of the configuration check dl_pkg::dl_cfg_valid against
# the figures that the specification fixes (dv/pkg/tb_cfg_valid.sv), called at run time.
PKG_BUILD := $(BUILD)/pkg

TESTS += pkg_cfg_valid

test_pkg_cfg_valid:
	$(call vl_binary_test,$(PKG_BUILD)/cfg_valid,tb_cfg_valid,-f rtl/pkg/pkg.f -Idv/common \
	  dv/common/dl_common_tb_pkg.sv dv/pkg/tb_cfg_valid.sv,)
