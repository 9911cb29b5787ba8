# Core verification (dl_core): Spike comparison of directed, C and random programs, self-checking
# tests of what Spike does not model (interrupts, injected errors, debug, backup and restore), and
# the core's measurements. Everything builds under $(BUILD)/core/: one test-bench binary for all
# programs (chosen by plusargs), each program's ELF, memory image and Spike trace (cached by ELF
# hash). Test programs are in dv/tests/cases/core/; dv/core/ holds the test bench (tb/), the
# start-up code and linker script (sw/) and the scripts (scripts/).

CORE_BUILD   := $(BUILD)/core
CORE_PROG    := $(CORE_BUILD)/prog
CORE_SIM_DIR := $(CORE_BUILD)/sim
CORE_SIM     := $(CORE_SIM_DIR)/Vdl_core_tb
CORE_CASES   := dv/tests/cases/core
CORE_SW      := dv/core/sw
CORE_SCRIPTS := dv/core/scripts
CORE_CC      ?= riscv64-unknown-elf-gcc
CORE_SPIKE   ?= spike
CORE_PYTHON  ?= python3
CORE_ARCH    := -march=rv32imac_zicsr_zifencei_zba_zbb -mabi=ilp32
CORE_LDFLAGS := -nostdlib -nostartfiles -T $(CORE_SW)/link.ld -Wl,--no-warn-rwx-segments
CORE_ASFLAGS := $(CORE_ARCH) -mno-relax -I$(CORE_SW) $(CORE_LDFLAGS)
CORE_CFLAGS  := $(CORE_ARCH) -O2 -ffreestanding -fno-common -fno-tree-loop-distribute-patterns \
                -I$(CORE_SW) -Wall $(CORE_LDFLAGS)
CORE_CRT0    := $(CORE_SW)/crt0.S
CORE_SW_DEPS := $(CORE_CRT0) $(CORE_SW)/link.ld $(wildcard $(CORE_SW)/*.h) dv/core/unit.mk

# The design: rtl/core/core.f (dl_core and its parts). CORE_RTL_F can point elsewhere (a stub)
# to try the test bench alone; a missing file list fails the build.
CORE_RTL_F   ?= rtl/core/core.f
# The package and common-cell lists, unless the core's list already includes them.
CORE_PKG_F    = $(if $(shell grep -sE 'pkg\.f|dl_pkg\.sv' $(CORE_RTL_F)),,-f rtl/pkg/pkg.f) \
                $(if $(shell grep -sE 'common\.f' $(CORE_RTL_F)),,-f rtl/common/common.f)
CORE_TB_SRCS := $(wildcard dv/core/tb/*.sv dv/core/tb/*.svh dv/core/tb/*.f dv/common/*.sv \
                  dv/common/*.svh)
CORE_RTL_SRCS = $(shell sed -n 's/^\([^-+ ][^ ]*\.svh\{0,1\}\)$$/\1/p' $(CORE_RTL_F) 2>/dev/null)

$(CORE_SIM): $(CORE_TB_SRCS) $(CORE_RTL_SRCS) $(wildcard $(CORE_RTL_F)) dv/core/unit.mk
	@[ -f $(CORE_RTL_F) ] || { echo "FAIL: $(CORE_RTL_F) missing: no dl_core to test"; exit 1; }
	@mkdir -p $(CORE_SIM_DIR)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(CORE_SIM_DIR) --top-module dl_core_tb \
	  --output-split 20000 --output-split-cfuncs 500 \
	  $(CORE_PKG_F) -f $(CORE_RTL_F) -f dv/core/tb/tb.f -GPreset=0 -o Vdl_core_tb

# Programs: assembly or C from dv/tests/cases/core/, random streams generated here.
$(CORE_PROG)/%.elf: $(CORE_CASES)/%.S $(CORE_SW_DEPS)
	@mkdir -p $(CORE_PROG)
	$(CORE_CC) $(CORE_ASFLAGS) $(CORE_CRT0) $< -o $@

$(CORE_PROG)/%.elf: $(CORE_CASES)/%.c $(CORE_SW_DEPS)
	@mkdir -p $(CORE_PROG)
	$(CORE_CC) $(CORE_CFLAGS) $(CORE_CRT0) $< -lgcc -o $@

$(CORE_PROG)/rand_%.S: $(CORE_SCRIPTS)/rvgen.py
	@mkdir -p $(CORE_PROG)
	$(CORE_PYTHON) $(CORE_SCRIPTS)/rvgen.py --seed $* $(CORE_RVGEN_ARGS_$*) -o $@

$(CORE_PROG)/%.elf: $(CORE_PROG)/%.S $(CORE_SW_DEPS)
	$(CORE_CC) $(CORE_ASFLAGS) $(CORE_CRT0) $< -o $@

# Memory image and the program's symbols for the test bench.
$(CORE_PROG)/%.img: $(CORE_PROG)/%.elf $(CORE_SCRIPTS)/elf2hex.py
	$(CORE_PYTHON) $(CORE_SCRIPTS)/elf2hex.py $< $(CORE_PROG)/$*
	@touch $@

# Spike's trace, cached under $(CORE_BUILD)/spike by ELF hash.
$(CORE_PROG)/%.exp: $(CORE_PROG)/%.elf $(CORE_SCRIPTS)/spike_run.py $(CORE_SW)/spike_platform.dts
	$(CORE_PYTHON) $(CORE_SCRIPTS)/spike_run.py $< $@ --cache $(CORE_BUILD)/spike \
	  --dts $(CORE_SW)/spike_platform.dts --spike $(CORE_SPIKE)

.PRECIOUS: $(CORE_PROG)/%.elf $(CORE_PROG)/%.img $(CORE_PROG)/%.exp $(CORE_PROG)/rand_%.S

# core_run <program>, <spike 0/1>, <plusargs>: builds and runs one program. `make test` runs tests
# in parallel sub-makes that share the binary and some programs: the binary builds under one
# lock, each program under a lock of its own (the Spike cache takes parallel runs).
core_prog_deps = $(CORE_PROG)/$1.img $(if $(filter 1,$2),$(CORE_PROG)/$1.exp)
core_deps = $(CORE_SIM) $(call core_prog_deps,$1,$2)
core_build = @mkdir -p $(CORE_BUILD) && \
  flock $(CORE_BUILD)/.prog-$1.lock $(MAKE) --no-print-directory $(call core_prog_deps,$1,$2) && \
  flock $(CORE_BUILD)/.build.lock $(MAKE) --no-print-directory $(CORE_SIM)
$(eval $(call test_bench,core,$(CORE_BUILD)/.build.lock,$(CORE_SIM),$$(CORE_TB_TESTS) \
  core_compare_negative core_ipc_target))
define core_run
	$(call core_build,$1,$2)
	$(CORE_SIM) $(VRUNFLAGS) +name=$1 +fabric_hex=$(CORE_PROG)/$1.fabric.hex \
	  +spm_hex=$(CORE_PROG)/$1.spm.hex $$(cat $(CORE_PROG)/$1.plusargs) \
	  $(if $(filter 1,$2),+exp=$(CORE_PROG)/$1.exp) +rtl_log=$(CORE_PROG)/$1.rtl.log $3
endef

# core_test <test>, <program>, <spike 0/1>, <plusargs>
define core_test
TESTS += core_$1
CORE_TB_TESTS += core_$1
test_core_$1: FORCE
	$$(call core_run,$2,$3,$4)
endef

# Spike comparisons: directed assembly (one per instruction class), C programs, random streams.
CORE_DIRECTED := alu branch ldst rvc zb muldiv amo fencei csr traps misaligned umode pmp \
                 pmp_straddle
CORE_C        := sort crc32 matmul recursion
CORE_RAND     := 1 2 3 4 5 6
CORE_RVGEN_ARGS_5 := --compressed-only
CORE_RVGEN_ARGS_6 := --length 8000 --no-compressed
CORE_RVGEN_ARGS_7 := --irq
CORE_RVGEN_ARGS_8 := --irq --length 4000

$(foreach p,$(CORE_DIRECTED) $(CORE_C),$(eval $(call core_test,$p,$p,1,)))
$(foreach s,$(CORE_RAND),$(eval $(call core_test,rand_$s,rand_$s,1,+seed=$s)))

# The same programs with zero-wait memories (a different schedule inside the core).
$(eval $(call core_test,matmul_fast,matmul,1,+fast))
$(eval $(call core_test,rand_1_fast,rand_1,1,+fast))
# Heavy backpressure: slow fetch and data.
$(eval $(call core_test,rand_2_slow,rand_2,1,+fetch_lat_max=12 +fetch_ready_pct=30 \
  +data_gnt_pct=25 +fab_lat_max=20 +seed=7))

# Random interrupts during random streams, compared with Spike outside the program's transparent
# handler: every interrupt must be precise and leave no trace in the stream.
$(eval $(call core_test,rand_irq,rand_7,1,+irq_rate=5 +seed=11))
$(eval $(call core_test,rand_irq_slow,rand_8,1,+irq_rate=20 +fetch_lat_max=6 +data_gnt_pct=40 \
  +fab_lat_max=14 +seed=12))

# Breakpoint exceptions, compared with Spike: triggers with action 0 (the m and u privilege bits
# and the execute, load and store bits of mcontrol), ebreak and c.ebreak in M and U mode.
$(eval $(call core_test,trig_priv,trig_priv,1,))

# Self-checking tests (Spike does not model the platform's interrupts, errors or debug).
$(eval $(call core_test,irq,irq,0,))
$(eval $(call core_test,faults,faults,0,+inject_errors))
$(eval $(call core_test,debug,debug,0,+test=debug))
# Rollback through hold, clear and restore, compared with Spike across it.
$(eval $(call core_test,restore,crc32,1,+test=restore +restore_at=3000 +restore_gap=200 \
  +restore_period=4000 +restore_times=3))
$(eval $(call core_test,restore_rand,rand_3,1,+test=restore +restore_at=1500 +restore_gap=37 \
  +restore_period=1500 +restore_times=4))
$(eval $(call core_test,clear,rand_4,1,+test=clear +restore_at=2500 +restore_times=1))

# The comparison itself can fail: alu's Spike trace with one register value changed (then, in a
# second run, ldst's with one store value changed) must make the run fail at that very commit.
CORE_CORRUPT = awk -v field=$2 '!d && NR >= 60 && $$(field - 2) == "1" { \
                 $$field = ($$field == "5a5a5a5a") ? "a5a5a5a5" : "5a5a5a5a"; d = NR } \
                 { print } END { print d - 1 > "$3" }' $1
define core_negative
	$(call CORE_CORRUPT,$(CORE_PROG)/$1.exp,$2,$(CORE_BUILD)/$1_bad.index) > $(CORE_BUILD)/$1_bad.exp
	! $(CORE_SIM) $(VRUNFLAGS) +name=$1 +fabric_hex=$(CORE_PROG)/$1.fabric.hex \
	  +spm_hex=$(CORE_PROG)/$1.spm.hex $$(cat $(CORE_PROG)/$1.plusargs) \
	  +exp=$(CORE_BUILD)/$1_bad.exp > $(CORE_BUILD)/$1_bad.log 2>&1
	grep -q "first mismatch at commit $$(cat $(CORE_BUILD)/$1_bad.index) .*: $3" \
	  $(CORE_BUILD)/$1_bad.log
endef
TESTS += core_compare_negative
test_core_compare_negative: FORCE
	$(call core_build,alu,1)
	$(call core_build,ldst,1)
	$(call core_negative,alu,7,register value)
	$(call core_negative,ldst,10,memory value)
	@echo PASS

# Core-level performance target: the matrix multiply kernel with zero-wait memories must reach
# the requirements' 1.1 IPC (the cluster figure also includes bank conflicts).
TESTS += core_ipc_target
test_core_ipc_target: FORCE
	$(call core_run,matmul,1,+test=perf +fast) > $(CORE_BUILD)/ipc_target.log
	$(CORE_PYTHON) $(CORE_SCRIPTS)/perf_figure.py ipc $(CORE_BUILD)/ipc_target.log --min 1.1

# Measurements: each prints one line with the figure.
.PHONY: perf_core_ipc perf_core_mispredict perf_core_loaduse
perf_core_ipc: FORCE
	$(call core_run,matmul,1,+test=perf +fast) > $(CORE_BUILD)/perf_ipc.log
	@$(CORE_PYTHON) $(CORE_SCRIPTS)/perf_figure.py ipc $(CORE_BUILD)/perf_ipc.log

perf_core_mispredict: FORCE
	$(call core_run,bench_mispredict,1,+test=perf +fast) > $(CORE_BUILD)/perf_mispredict.log
	@$(CORE_PYTHON) $(CORE_SCRIPTS)/perf_figure.py mispredict $(CORE_BUILD)/perf_mispredict.log

perf_core_loaduse: FORCE
	$(call core_run,bench_loaduse,1,+test=perf +fast) > $(CORE_BUILD)/perf_loaduse.log
	@$(CORE_PYTHON) $(CORE_SCRIPTS)/perf_figure.py loaduse $(CORE_BUILD)/perf_loaduse.log

# ---------------------------------------------------------------------------------------------
# Extended core tests (dv/core/tb_ext, top dl_core_ext_tb: the same environment with clock
# gating while asleep and the tests of dl_core_ext_pkg): the board-mgmt configuration, counters,
# debug triggers and stepping, WFI sleep and wake, boot address / hart ID / fetch enable, and
# rollback with an uncached access outstanding. Everything builds under $(BUILD)/core2/: one
# test bench per Preset (sim0, sim1), the programs per Preset (prog0 linked with link.ld or the
# program's own script, prog1 with link_bm.ld for the 4 KiB scratchpad of board-mgmt) and
# Spike's logs per platform (spike0, spike0cnt with Zicntr/Zihpm, spike1 with 4 PMP regions).
CORE2_BUILD    := $(BUILD)/core2
CORE2_TB_SRCS  := $(wildcard dv/core/tb_ext/*.sv dv/core/tb_ext/*.svh dv/core/tb_ext/*.f) \
                  $(CORE_TB_SRCS)
CORE2_ASFLAGS  := $(CORE_ARCH) -mno-relax -I$(CORE_SW) -nostdlib -nostartfiles \
                  -Wl,--no-warn-rwx-segments
CORE2_CFLAGS   := $(CORE_ARCH) -O2 -ffreestanding -fno-common -fno-tree-loop-distribute-patterns \
                  -I$(CORE_SW) -Wall -nostdlib -nostartfiles -Wl,--no-warn-rwx-segments
CORE2_SW_DEPS  := $(CORE_SW_DEPS) $(wildcard $(CORE_SW)/*.ld $(CORE_SW)/*.dts)
# linker script, Spike platform, Spike cache and PMP regions per Preset, or per program
CORE2_LD_0           := $(CORE_SW)/link.ld
CORE2_LD_1           := $(CORE_SW)/link_bm.ld
CORE2_LD_0_boot      := $(CORE_SW)/link_boot.ld
CORE2_DTS_0          := $(CORE_SW)/spike_platform.dts
CORE2_DTS_1          := $(CORE_SW)/spike_platform_bm.dts
CORE2_DTS_0_counters_spike := $(CORE_SW)/spike_platform_cnt.dts
CORE2_CACHE_0        := spike0
CORE2_CACHE_1        := spike1
CORE2_CACHE_0_counters_spike := spike0cnt
CORE2_PMP_0          := 16
CORE2_PMP_1          := 4
core2_pick = $(or $($1_$2_$3),$($1_$2))

$(CORE2_BUILD)/sim%/Vdl_core_ext_tb: $(CORE2_TB_SRCS) $(CORE_RTL_SRCS) $(wildcard $(CORE_RTL_F)) \
                                     dv/core/unit.mk
	@[ -f $(CORE_RTL_F) ] || { echo "FAIL: $(CORE_RTL_F) missing: no dl_core to test"; exit 1; }
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(@D) --top-module dl_core_ext_tb \
	  --output-split 20000 --output-split-cfuncs 500 \
	  $(CORE_PKG_F) -f $(CORE_RTL_F) -f dv/core/tb_ext/tb_ext.f -GPreset=$* -o Vdl_core_ext_tb

# core2_prog_rules <preset>: program, image and Spike rules of one Preset.
define core2_prog_rules
$(CORE2_BUILD)/prog$1/%.elf: $(CORE_CASES)/%.S $(CORE2_SW_DEPS)
	@mkdir -p $$(@D)
	$(CORE_CC) $(CORE2_ASFLAGS) -T $$(call core2_pick,CORE2_LD,$1,$$*) $(CORE_CRT0) $$< -o $$@

$(CORE2_BUILD)/prog$1/%.elf: $(CORE_CASES)/%.c $(CORE2_SW_DEPS)
	@mkdir -p $$(@D)
	$(CORE_CC) $(CORE2_CFLAGS) -T $$(call core2_pick,CORE2_LD,$1,$$*) $(CORE_CRT0) $$< -lgcc -o $$@

$(CORE2_BUILD)/prog$1/rand_%.S: $(CORE_SCRIPTS)/rvgen.py
	@mkdir -p $$(@D)
	$(CORE_PYTHON) $(CORE_SCRIPTS)/rvgen.py --seed $$* $$(CORE_RVGEN_ARGS_$$*) -o $$@

$(CORE2_BUILD)/prog$1/%.elf: $(CORE2_BUILD)/prog$1/%.S $(CORE2_SW_DEPS)
	$(CORE_CC) $(CORE2_ASFLAGS) -T $$(call core2_pick,CORE2_LD,$1,$$*) $(CORE_CRT0) $$< -o $$@

$(CORE2_BUILD)/prog$1/%.img: $(CORE2_BUILD)/prog$1/%.elf $(CORE_SCRIPTS)/elf2hex.py
	$(CORE_PYTHON) $(CORE_SCRIPTS)/elf2hex.py $$< $(CORE2_BUILD)/prog$1/$$*
	@touch $$@

$(CORE2_BUILD)/prog$1/%.exp: $(CORE2_BUILD)/prog$1/%.elf $(CORE_SCRIPTS)/spike_run.py \
                             $(CORE2_SW_DEPS)
	$(CORE_PYTHON) $(CORE_SCRIPTS)/spike_run.py $$< $$@ --spike $(CORE_SPIKE) \
	  --cache $(CORE2_BUILD)/$$(call core2_pick,CORE2_CACHE,$1,$$*) \
	  --dts $$(call core2_pick,CORE2_DTS,$1,$$*) --pmpregions $(CORE2_PMP_$1)

.PRECIOUS: $(CORE2_BUILD)/prog$1/%.elf $(CORE2_BUILD)/prog$1/%.img $(CORE2_BUILD)/prog$1/%.exp \
           $(CORE2_BUILD)/prog$1/rand_%.S
endef
$(eval $(call core2_prog_rules,0))
$(eval $(call core2_prog_rules,1))

# core2_run <preset>, <program>, <spike 0/1>, <plusargs>: builds (the binary under one lock per
# Preset, each program under its own) and runs.
core2_prog_deps = $(CORE2_BUILD)/prog$1/$2.img $(if $(filter 1,$3),$(CORE2_BUILD)/prog$1/$2.exp)
core2_deps = $(CORE2_BUILD)/sim$1/Vdl_core_ext_tb $(call core2_prog_deps,$1,$2,$3)
$(foreach p,0 1,$(eval $(call test_bench,core2_p$p,$(CORE2_BUILD)/.build$p.lock, \
  $(CORE2_BUILD)/sim$p/Vdl_core_ext_tb,$$(CORE2_TESTS_$p))))
define core2_run
	@mkdir -p $(CORE2_BUILD)
	@flock $(CORE2_BUILD)/.prog$1-$2.lock $(MAKE) --no-print-directory \
	  $(call core2_prog_deps,$1,$2,$3)
	@flock $(CORE2_BUILD)/.build$1.lock $(MAKE) --no-print-directory \
	  $(CORE2_BUILD)/sim$1/Vdl_core_ext_tb
	$(CORE2_BUILD)/sim$1/Vdl_core_ext_tb $(VRUNFLAGS) +name=$2 \
	  +fabric_hex=$(CORE2_BUILD)/prog$1/$2.fabric.hex +spm_hex=$(CORE2_BUILD)/prog$1/$2.spm.hex \
	  $$(cat $(CORE2_BUILD)/prog$1/$2.plusargs) \
	  $(if $(filter 1,$3),+exp=$(CORE2_BUILD)/prog$1/$2.exp) \
	  +rtl_log=$(CORE2_BUILD)/prog$1/$2.rtl.log $4
endef

# core2_test <test>, <preset>, <program>, <spike 0/1>, <plusargs>
define core2_test
TESTS += core_$1
CORE2_TESTS_$2 += core_$1
test_core_$1: FORCE
	$$(call core2_run,$2,$3,$4,$5)
endef

# Board-mgmt (Preset 1: 4 PMP regions, 128-entry BHT, 8-entry BTB, 4 KiB scratchpad): the
# Spike comparisons of the instruction classes, PMP (pmp.S's regions 4 and 5 do not exist
# there; pmp4.S uses all four), random streams, heavy backpressure, the trigger privilege bits
# and breakpoints (trig_priv.S), counters and the rollback.
CORE2_BM_PROGS := alu branch ldst rvc zb muldiv amo pmp pmp4 csr traps umode misaligned fencei
CORE2_BM_RAND  := 1 2 3 5
$(foreach p,$(CORE2_BM_PROGS),$(eval $(call core2_test,bm_$p,1,$p,1,)))
$(foreach s,$(CORE2_BM_RAND),$(eval $(call core2_test,bm_rand_$s,1,rand_$s,1,+seed=$s)))
$(eval $(call core2_test,bm_rand_2_slow,1,rand_2,1,+fetch_lat_max=12 +fetch_ready_pct=30 \
  +data_gnt_pct=25 +fab_lat_max=20 +seed=7))
$(eval $(call core2_test,bm_trig_priv,1,trig_priv,1,))
$(eval $(call core2_test,bm_counters,1,counters,0,+test=counters +fab_lat_min=3 +fetch_lat_max=6 \
  +data_gnt_pct=30))
$(eval $(call core2_test,bm_rollback_uncached,1,rollback_uncached,1,+test=rollback_uncached \
  +fab_lat_min=6 +fab_lat_max=10 +restore_at=300 +restore_times=4 +seed=21))

# Flow-offload (Preset 0): counters (self-checking, and the part Spike models), debug triggers,
# ebreaku and stepping, WFI with the clock gated, boot, rollback with an uncached access.
$(eval $(call core2_test,counters,0,counters,0,+test=counters +fab_lat_min=3 +fetch_lat_max=6 \
  +data_gnt_pct=30))
$(eval $(call core2_test,counters_spike,0,counters_spike,1,))
$(eval $(call core2_test,debug_ext,0,debug_ext,0,+test=debug_ext))
$(eval $(call core2_test,debug_step,0,debug_step,0,+test=debug_step))
$(eval $(call core2_test,wfi,0,wfi,0,+test=wfi +gate_clock))
$(eval $(call core2_test,boot,0,boot,0,+test=boot +boot_addr=80040004 +hart_id=5a5a0003 \
  +fetch_enable_at=200 +fetch_enable_drop_at=400))
$(eval $(call core2_test,rollback_uncached,0,rollback_uncached,1,+test=rollback_uncached \
  +fab_lat_min=6 +fab_lat_max=10 +restore_at=300 +restore_times=6 +seed=22))

# Lint and elaboration of dl_core alone at both presets.
LINT_UNIT_TOPS += dl_core_lint
LINT_FILES_dl_core_lint := rtl/pkg/pkg.f rtl/common/common.f rtl/core/core.f

# Lint and elaboration of dl_fpu alone at both presets (a unit of its own, not yet in dl_core).
LINT_TOPS += dl_fpu_lint
LINT_FILES_dl_fpu_lint := rtl/pkg/pkg.f rtl/common/common.f rtl/core/fpu.f
