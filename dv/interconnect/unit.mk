# Interconnect (rtl/interconnect) and AXI slave port (rtl/fabric/dl_fabric_slv*): lint tops.
# Each wrapper in lint/ instantiates one unit with every port connected, at Preset 0 and 1.
# The scratchpad banks are RAM macros in both presets, so their simulation models
# (rtl/common/tech_models.f, not read by synthesis) come with the interconnect list.
INTERCONNECT_F := rtl/interconnect/interconnect.f rtl/common/tech_models.f
FABRIC_SLV_F   := rtl/fabric/fabric_slv.f

LINT_UNIT_TOPS += dl_data_router_lint dl_spm_lint dl_periph_xbar_lint dl_fabric_slv_lint
LINT_FILES_dl_data_router_lint := $(INTERCONNECT_F)
LINT_FILES_dl_spm_lint         := $(INTERCONNECT_F)
LINT_FILES_dl_periph_xbar_lint := $(INTERCONNECT_F)
LINT_FILES_dl_fabric_slv_lint  := $(FABRIC_SLV_F)
