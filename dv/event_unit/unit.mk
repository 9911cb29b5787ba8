# Event unit (dl_event) register bench, dv/event_unit: the event page's registers against a
# model written from the event unit document, event-line pulses and the interrupt outputs.
# One Verilator --binary build at board-mgmt (Preset 1) in $(BUILD)/event_unit/p1/; the test
# runs it with a fixed seed.
EVENT_UNIT_DEPS := $(wildcard dv/event_unit/*.sv dv/event_unit/*.svh dv/event_unit/*.f \
                   rtl/event/*.sv rtl/pkg/*.sv rtl/common/*.sv dv/common/*.sv*)

$(BUILD)/event_unit/p%/Vtb_event_unit: $(EVENT_UNIT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(@D) --top-module tb_event_unit \
	  -GPreset=$* -f dv/event_unit/tb_event_unit.f -o Vtb_event_unit > $(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; exit 1; }

TESTS += event_unit_bm
test_event_unit_bm: $(BUILD)/event_unit/p1/Vtb_event_unit
	$< $(VRUNFLAGS) +seed=311 +ops=600
