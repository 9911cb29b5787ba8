# Floating-point unit (dl_fpu) verification: the class-based unit bench of dv/fpu/ with the
# reference of dv/fpu/fpu_ref.c (an IEEE 754 binary32 implementation written from the RISC-V
# ISA manual) compiled in over DPI. One Verilator --binary build at flow-offload (the preset
# that has the unit) in $(BUILD)/fpu/p0/, shared by the bench's tests (flock serializes tests
# that build it at once). The reference itself is cross-checked against the host's binary32
# arithmetic (fpu_ref_host) and against Spike in all five rounding modes (fpu_ref_spike).

FPU_DV_BUILD := $(BUILD)/fpu
FPU_RTL_F    ?= rtl/core/fpu.f
# the shared package and the leading-zero counter, unless the unit's list already reads them
FPU_RTL_SRC  ?= $(if $(shell grep -s dl_pkg.sv $(FPU_RTL_F)),,rtl/pkg/dl_pkg.sv) \
                $(if $(shell grep -s dl_lzc.sv $(FPU_RTL_F)),,rtl/common/dl_lzc.sv) -f $(FPU_RTL_F)
FPU_DV_SV    := dv/common/dl_common_tb_pkg.sv dv/fpu/fpu_if.sv dv/fpu/fpu_tb_pkg.sv \
                dv/fpu/tb_fpu.sv
FPU_DV_DEPS  := $(wildcard dv/fpu/*.sv dv/fpu/*.svh dv/fpu/*.c dv/fpu/*.h) \
                $(wildcard rtl/core/dl_fpu*.sv rtl/core/fpu.f rtl/pkg/*.sv rtl/common/*.sv) \
                dv/common/dl_common_tb_pkg.sv dv/common/dl_tb_report.svh
FPU_DV_BIN   := $(FPU_DV_BUILD)/p0/Vtb_fpu
# The bench's C++ at -O1 (after VOPT_FAST): the build is most of the suite's processor time,
# and -O1 compiles it in about 80 % of -O2's time with the same run time.
FPU_DV_OPT   := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
# The reference changes the host's rounding mode around each binary64 operation.
FPU_REF_CFLAGS := -O2 -frounding-math

ifeq ($(FPU_DV_LOCKED),1)
$(FPU_DV_BIN): $(FPU_DV_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) $(VOPT_FAST) $(FPU_DV_OPT) --binary --quiet-stats --Mdir $(@D) \
	  --top-module tb_fpu -GPreset=0 $(FPU_RTL_SRC) +incdir+dv/common +incdir+dv/fpu \
	  -CFLAGS -frounding-math -CFLAGS -I$(CURDIR)/dv/fpu $(FPU_DV_SV) dv/fpu/fpu_ref.c \
	  -o Vtb_fpu
else
$(FPU_DV_BIN): $(FPU_DV_DEPS)
	@mkdir -p $(@D)
	@flock $(@D).lock $(MAKE) --no-print-directory FPU_DV_LOCKED=1 $@
endif
$(eval $(call test_bench,fpu_p0,$(FPU_DV_BUILD)/p0.lock,FPU_DV_LOCKED=1 $(FPU_DV_BIN),fpu_%))

# $(call fpu_dv_run,<test>,<seed>[,<plusargs>])
fpu_dv_run = $(FPU_DV_BIN) $(VRUNFLAGS) +test=$1 +seed=$2 $3

FPU_DV_TESTS := directed random flush divsqrt
TESTS += $(addprefix fpu_,$(FPU_DV_TESTS)) fpu_ref_host fpu_ref_spike
# The reference cross-checks run no Verilator model (no coverage data).
COV_NO_SIM += fpu_ref_host fpu_ref_spike

# directed: the special values crossed over operations and modes at full rate, with the
# latency and throughput figures
test_fpu_directed: $(FPU_DV_BIN)
	$(call fpu_dv_run,directed,11)

# random: two seeds, 400,000 operations each, gaps and backpressure
test_fpu_random: $(FPU_DV_BIN)
	$(call fpu_dv_run,random,21) && $(call fpu_dv_run,random,22)

# flush: flushes at random points, resets under traffic
test_fpu_flush: $(FPU_DV_BIN)
	$(call fpu_dv_run,flush,31)

# divsqrt: divide and square root mixed with pipelined operations
test_fpu_divsqrt: $(FPU_DV_BIN)
	$(call fpu_dv_run,divsqrt,41)

# The reference against the host's binary32 arithmetic in RNE, RTZ, RDN and RUP.
FPU_HOST_CC ?= gcc
$(FPU_DV_BUILD)/fpu_ref_check: dv/fpu/fpu_ref_check.c dv/fpu/fpu_ref.c dv/fpu/fpu_ref.h
	@mkdir -p $(@D)
	$(FPU_HOST_CC) $(FPU_REF_CFLAGS) -o $@ dv/fpu/fpu_ref_check.c dv/fpu/fpu_ref.c -lm

test_fpu_ref_host: $(FPU_DV_BUILD)/fpu_ref_check
	$< 50000 0x5eed

# The reference against Spike in all five modes (RMM included): a generated rv32 Zfinx program
# of 4,000 vectors, Spike's commit log, the comparison.
FPU_RV_CC    ?= riscv64-unknown-elf-gcc
FPU_SPIKE    ?= spike
FPU_SPIKE_DIR := $(FPU_DV_BUILD)/spike
$(FPU_DV_BUILD)/fpu_spike_check: dv/fpu/fpu_spike_check.c dv/fpu/fpu_ref.c dv/fpu/fpu_ref.h
	@mkdir -p $(@D)
	$(FPU_HOST_CC) $(FPU_REF_CFLAGS) -o $@ dv/fpu/fpu_spike_check.c dv/fpu/fpu_ref.c -lm

test_fpu_ref_spike: $(FPU_DV_BUILD)/fpu_spike_check
	@mkdir -p $(FPU_SPIKE_DIR)
	$< gen 4000 0x5eed $(FPU_SPIKE_DIR)/vectors.S $(FPU_SPIKE_DIR)/vectors.txt
	$(FPU_RV_CC) -march=rv32imac_zfinx -mabi=ilp32 -nostdlib -nostartfiles -static -Wl,-N \
	  -Wl,--no-warn-rwx-segments -Wl,-Ttext=0x80000000 -o $(FPU_SPIKE_DIR)/vectors.elf \
	  $(FPU_SPIKE_DIR)/vectors.S
	$(FPU_SPIKE) --isa=rv32imac_zfinx_zba_zbb -l --log-commits $(FPU_SPIKE_DIR)/vectors.elf \
	  2> $(FPU_SPIKE_DIR)/commits.log
	$< cmp $(FPU_SPIKE_DIR)/vectors.txt $(FPU_SPIKE_DIR)/commits.log
