# Scratchpad (dl_spm) verification: the class-based test bench of dv/spm/ with the C++
# transaction-level reference model of dv/model/ compiled in over DPI. One Verilator --binary
# build per preset in $(BUILD)/spm_dv/p<preset>/ (shared by the tests; flock serializes tests
# that build it at once); each test runs both presets with fixed seeds.
# `make perf_spm_hammer` prints the hammer measurement of both presets.

SPM_DV_BUILD := $(BUILD)/spm_dv
SPM_DV_MODEL := $(sort $(wildcard dv/model/*.cc))
SPM_DV_SV    := dv/common/dl_common_tb_pkg.sv dv/spm/spm_if.sv dv/spm/spm_tb_pkg.sv \
                dv/spm/tb_spm.sv
SPM_DV_DEPS  := $(SPM_DV_MODEL) $(wildcard dv/model/*.h dv/spm/*.sv dv/spm/*.svh) \
                $(wildcard rtl/interconnect/*.sv rtl/common/*.sv rtl/pkg/*.sv) \
                dv/common/dl_tb_report.svh $(wildcard rtl/common/tech/*.sv) \
                $(wildcard rtl/interconnect/*.f rtl/common/*.f)
SPM_DV_BINS  := $(SPM_DV_BUILD)/p0/Vtb_spm $(SPM_DV_BUILD)/p1/Vtb_spm
# Simulation models of the RAM macros, unless the interconnect list already reads them.
SPM_DV_TECH  := $(if $(shell grep -s tech_models.f rtl/interconnect/interconnect.f),,\
                  -f rtl/common/tech_models.f)

# The tests are separate makes that all need both binaries: the build takes the lock, and a make
# inside it builds only what is still out of date once the lock is held (SPM_DV_LOCKED).
ifeq ($(SPM_DV_LOCKED),1)
$(SPM_DV_BUILD)/p%/Vtb_spm: $(SPM_DV_DEPS)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(@D) \
	  --top-module tb_spm -GPreset=$* -f rtl/interconnect/interconnect.f $(SPM_DV_TECH) \
	  +incdir+dv/common +incdir+dv/spm -CFLAGS -I$(CURDIR)/dv/model \
	  $(SPM_DV_SV) $(SPM_DV_MODEL) -o Vtb_spm
else
$(SPM_DV_BUILD)/p%/Vtb_spm: $(SPM_DV_DEPS)
	@mkdir -p $(@D)
	@flock $(@D).lock $(MAKE) --no-print-directory SPM_DV_LOCKED=1 $@
endif
$(foreach p,0 1,$(eval $(call test_bench,spm_p$p,$(SPM_DV_BUILD)/p$p.lock, \
  SPM_DV_LOCKED=1 $(SPM_DV_BUILD)/p$p/Vtb_spm,spm_%)))

# $(call spm_dv_run,<preset>,<test>,<seed>[,<plusargs>])
spm_dv_run = $(SPM_DV_BUILD)/p$1/Vtb_spm $(VRUNFLAGS) +test=$2 +seed=$3 $4

SPM_DV_TESTS := random lrsc atomic reset hammer counters
TESTS += $(addprefix spm_,$(SPM_DV_TESTS))

# random: two seeds per preset, 20,000 cycles each
test_spm_random: $(SPM_DV_BINS)
	$(call spm_dv_run,0,random,101,+cycles=20000) && \
	$(call spm_dv_run,0,random,103,+cycles=20000) && \
	$(call spm_dv_run,1,random,102,+cycles=20000) && \
	$(call spm_dv_run,1,random,104,+cycles=20000)

test_spm_lrsc: $(SPM_DV_BINS)
	$(call spm_dv_run,0,lrsc,601) && $(call spm_dv_run,1,lrsc,602)

test_spm_atomic: $(SPM_DV_BINS)
	$(call spm_dv_run,0,atomic,201) && $(call spm_dv_run,1,atomic,202)

test_spm_reset: $(SPM_DV_BINS)
	$(call spm_dv_run,0,reset,301,+cycles=12000) && \
	$(call spm_dv_run,1,reset,302,+cycles=12000)

test_spm_hammer: $(SPM_DV_BINS)
	$(call spm_dv_run,0,hammer,401) && $(call spm_dv_run,1,hammer,402)

test_spm_counters: $(SPM_DV_BINS)
	$(call spm_dv_run,0,counters,501,+cycles=8000) && \
	$(call spm_dv_run,1,counters,502,+cycles=8000)

# The hammer measurement alone: both presets, the measurement lines and the verdict.
.PHONY: perf_spm_hammer
perf_spm_hammer: $(SPM_DV_BINS)
	@rc=0; for p in 0 1; do \
	  $(SPM_DV_BUILD)/p$$p/Vtb_spm $(VRUNFLAGS) +test=hammer +seed=$$((401 + p)) \
	    > $(SPM_DV_BUILD)/perf_hammer_p$$p.log 2>&1 || rc=1; \
	  grep -E '^(hammer:|PASS|FAIL)' $(SPM_DV_BUILD)/perf_hammer_p$$p.log; \
	done; exit $$rc
