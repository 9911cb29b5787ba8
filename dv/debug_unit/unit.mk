# Debug module (dl_debug) unit bench, dv/debug_unit: the module alone with the APB agent, models
# of the harts, their debug register ports and the bus master's targets, and the debug module's
# model (dv/model/dl_debug_model.svh) predicting every register read. One Verilator --binary
# build at board-mgmt (Preset 1) in $(BUILD)/debug_unit/p1/; the test runs it with a fixed seed.
DEBUG_UNIT_DEPS := $(wildcard dv/debug_unit/*.sv dv/debug_unit/*.svh dv/debug_unit/*.f \
                   rtl/debug/*.sv rtl/pkg/*.sv rtl/common/*.sv dv/agents/apb/*.sv* \
                   dv/common/*.sv* dv/model/dl_debug_model.svh)

$(BUILD)/debug_unit/p%/Vtb_debug_unit: $(DEBUG_UNIT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(@D) --top-module tb_debug_unit \
	  -GPreset=$* -f dv/debug_unit/tb_debug_unit.f -o Vtb_debug_unit > $(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; exit 1; }

TESTS += debug_unit_bm
test_debug_unit_bm: $(BUILD)/debug_unit/p1/Vtb_debug_unit
	$< $(VRUNFLAGS) +seed=301 +ops=60
