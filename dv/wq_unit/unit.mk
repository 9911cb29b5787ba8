# Work-queue dispatcher (dl_wq) register bench, dv/wq_unit: registers, pushes, try-pops,
# watermarks, overflow, events and the host interrupt against a model written from the
# work-queue dispatcher document. One Verilator --binary build at board-mgmt (Preset 1) in
# $(BUILD)/wq_unit/p1/; the test runs it with a fixed seed.
WQ_UNIT_DEPS := $(wildcard dv/wq_unit/*.sv dv/wq_unit/*.svh dv/wq_unit/*.f rtl/wq/*.sv \
                rtl/pkg/*.sv rtl/common/*.sv rtl/common/tech/*.sv dv/common/*.sv*)

$(BUILD)/wq_unit/p%/Vtb_wq_unit: $(WQ_UNIT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(@D) --top-module tb_wq_unit \
	  -GPreset=$* -f dv/wq_unit/tb_wq_unit.f -o Vtb_wq_unit > $(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; exit 1; }

TESTS += wq_unit_bm
test_wq_unit_bm: $(BUILD)/wq_unit/p1/Vtb_wq_unit
	$< $(VRUNFLAGS) +seed=321 +ops=800
