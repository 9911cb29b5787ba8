# Top-level units (rtl/top). Cluster control's tests are in dv/slave (register-port tests).
LINT_UNIT_TOPS += dl_cluster_ctrl_lint
LINT_FILES_dl_cluster_ctrl_lint := rtl/pkg/pkg.f rtl/common/common.f rtl/top/top.f

# The cluster top level (dl_cluster): lint and elaboration of the whole cluster at both presets.
LINT_TOPS += dl_cluster_lint
LINT_FILES_dl_cluster_lint := rtl/dl_cluster.f
LINT_FIRST += dl_cluster_lint

# ---------------------------------------------------------------------------------------------
# Top-level tests (tb_top, dv/top): the whole cluster with the AXI memory agent on the master
# port (fabric memory holding every core's program) and the AXI master agent on the slave port
# (the host). Everything builds under $(BUILD)/top/: one test bench per Preset (p<P>/sim), the
# programs per Preset, program set and core (p<P>/<set>/core<i>: ELF, memory image, Spike's
# trace; the default set is prog), the runs' logs and coverage files (run/<test>).
# Program layout, per Preset: core i's code in 64 KiB at 0x8000_0000 + 0x1_0000 * i, its
# uncached results at +0x8000 in that window; the scratchpad split into eight regions of
# SPM bytes / 8: region i for core i, region 6 for the host's own traffic, region 7 for the
# shared AMO word (its first word).
# ---------------------------------------------------------------------------------------------
TOP_BUILD   := $(BUILD)/top
TOP_DV      := dv/top
TOP_CASES   := dv/tests/cases/top
TOP_CC      ?= riscv64-unknown-elf-gcc
TOP_PYTHON  ?= python3
TOP_SPIKE   ?= spike
TOP_AMO_N   := 16
TOP_CORES_0 := 0 1 2 3 4 5
TOP_CORES_1 := 0 1 2
TOP_SPM_0   := 0x20000
TOP_SPM_1   := 0x1000
TOP_DTS_0   := dv/core/sw/spike_platform.dts
TOP_DTS_1   := dv/core/sw/spike_platform_bm.dts
TOP_PMP_0   := 16
TOP_PMP_1   := 4
# The addresses of the layout, per Preset (and core), computed by one shell call when the make
# files are read: every test runs make two or three times, and a shell per use cost seconds.
TOP_ADDRS := $(shell for p in 0 1; do s=$$(( p ? $(TOP_SPM_1) : $(TOP_SPM_0) )); \
  printf 'TOP_REGION_%d=0x%x TOP_SHARED_%d=0x%x ' $$p $$((s / 8)) \
    $$p $$((0x10000000 + s / 8 * 7)); \
  for c in 0 1 2 3 4 5; do \
    printf 'TOP_SPM_OWN_%d_%d=0x%x ' $$p $$c $$((0x10000000 + s / 8 * c)); \
  done; \
done; \
for c in 0 1 2 3 4 5; do \
  printf 'TOP_FAB_%d=0x%x TOP_FAB_RES_%d=0x%x ' $$c $$((0x80000000 + 0x10000 * c)) \
    $$c $$((0x80008000 + 0x10000 * c)); \
done)
$(foreach a,$(TOP_ADDRS),$(eval $(subst =, := ,$a)))
top_region   = $(TOP_REGION_$1)
top_spm_own  = $(TOP_SPM_OWN_$1_$2)
top_shared   = $(TOP_SHARED_$1)
top_fab      = $(TOP_FAB_$2)
top_fab_res  = $(TOP_FAB_RES_$2)

TOP_TB_SRCS := -Irtl/include -Idv/common -Idv/agents/axi -Idv/agents/axi_master -Idv/core/tb \
               -Idv/agents/apb -Idv/model -I$(TOP_DV) dv/common/dl_common_tb_pkg.sv \
               dv/agents/apb/dl_apb_if.sv dv/agents/apb/dl_apb_agent_pkg.sv \
               dv/agents/axi/dl_axi_if.sv \
               dv/agents/axi/dl_axi_agent_pkg.sv dv/agents/axi/dl_axi_tb_bridge.sv \
               dv/agents/axi_master/dl_axi_master_pkg.sv \
               dv/agents/axi_master/dl_axi_master_bridge.sv dv/assertions/dl_axi_master_checker.sv \
               $(TOP_DV)/top_trace_if.sv $(TOP_DV)/top_ctrl_if.sv $(TOP_DV)/top_inject_if.sv \
               $(TOP_DV)/top_unit_if.sv \
               $(TOP_DV)/top_tb_pkg.sv $(TOP_DV)/tb_top.sv
# The cluster model (C++ over DPI) that the host scoreboard compares with; the scratchpad
# model's files build with it (dv/model/ is one library).
TOP_MODEL   := $(sort $(wildcard dv/model/*.cc))
TOP_DEPS    := $(shell sed -n 's/^\([^-+/][^ ]*\.svh\{0,1\}\)$$/\1/p' rtl/dl_cluster.f \
                 rtl/pkg/pkg.f rtl/common/common.f rtl/common/tech_models.f rtl/core/core.f \
                 rtl/top/top.f rtl/recovery/recovery.f 2>/dev/null) \
               $(wildcard $(TOP_DV)/*.sv $(TOP_DV)/*.svh dv/agents/axi/*.sv* \
                 dv/agents/axi_master/*.sv* dv/agents/apb/*.sv* dv/model/*.svh \
                 dv/core/tb/dl_core_commit_rec.svh \
                 dv/core/tb/dl_core_scoreboard.svh dv/common/*.sv*) \
               dv/assertions/dl_axi_master_checker.sv rtl/dl_cluster.f $(TOP_MODEL) \
               $(wildcard dv/model/*.h)

# The largest build, which every top-level test waits for: its code in four parts
# (--output-groups 4, fixed, so that what is compiled does not depend on the machine),
# compiled in parallel, as many at a time as there are processors up to four (TOP_VL_JOBS;
# each compile of a part takes a gigabyte or more).
TOP_VL_JOBS := --build-jobs $(shell n=$$(nproc); echo $$((n < 4 ? n : 4)))
# TOP_VOPT_<P>: the C++ optimization of Preset P's bench, in place of VOPT_FAST (-O2). A copy of
# board-mgmt's verilated bench compiled at -O2, -O1 and -O0 (the code that runs once at -O0
# each time): the code that runs every cycle, the C++ models and the run-time library took
# 518 s of processor time at -O2, 344 s at -O1 and 189 s at -O0 (the code that runs once 96 s
# more); the test bench's classes alone, whose coroutines are the hardest part for the
# compiler, 262 s, 157 s and 59 s. Its five longest tests took 190 s at -O2 and 200 s at -O1
# (six runs each, within the spread of repeated runs); -O0 runs several times slower (the core
# bench eight times). In `make test`, with the test bench's coverage counters off as well
# (Makefile, COV_TB_OFF), the builds took 655 s (flow-offload) and 470 s (board-mgmt) at -O1,
# against 925 s and 651 s at -O2 without that, and the top-level tests 3,392 s and 949 s
# against 3,560 s and 998 s (top_matmul 269 s against 302 s).
TOP_VOPT_0 := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
              -MAKEFLAGS VM_PARALLEL_BUILDS=1
TOP_VOPT_1 := $(TOP_VOPT_0)
# -Wno-UNOPTFLAT: the upset tests force the cores' output bundles (core_out), and Verilator does
# not split a forced struct, so the grant-to-cancel path through dl_hmr looks like a loop at
# the struct level; there is none at the bit level (a performance warning only).
# -Wno-MULTIDRIVEN: the pipeline upsets write a core's EX/MEM register from the test bench,
# 0.2 ns after the edge at which the register loads (never at the same time).
$(TOP_BUILD)/p%/sim/Vtb_top: $(TOP_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Wno-UNOPTFLAT -Wno-MULTIDRIVEN --coverage-user --binary --quiet-stats \
	  --Mdir $(@D) \
	  --top-module tb_top --output-split 20000 --output-split-cfuncs 500 --output-groups 4 \
	  -GPreset=$* \
	  -f rtl/dl_cluster.f $(TOP_TB_SRCS) -CFLAGS -I$(CURDIR)/dv/model $(TOP_VOPT_$*) $(TOP_VL_JOBS) \
	  $(TOP_MODEL) -o Vtb_top

# Programs. A program set is a folder $(TOP_BUILD)/p<P>/<set>/ with one program per core: its
# ELF (core<i>.elf), memory image (core<i>.fabric.hex, .spm.hex, .plusargs with tohost and the
# tb_ symbols) and Spike's trace (core<i>.exp). A test names its set (top_test's fourth argument);
# the default set prog runs top_prog.S on every core. Sources may include top_prog.S (its main
# renamed) to end with its workload, so that the environment's end-of-run checks apply.
TOP_ARCH      := -march=rv32imac_zicsr_zifencei_zba_zbb -mabi=ilp32
TOP_CFLAGS    := -O2 -ffreestanding -fno-common -fno-tree-loop-distribute-patterns -Wall
TOP_NM        ?= riscv64-unknown-elf-nm
TOP_PROG_DEPS := $(TOP_CASES)/top_prog.S $(TOP_DV)/sw/top_link.ld dv/core/sw/crt0.S \
                 dv/core/sw/dl_test.h

# top_cc <preset>, <core>, <source>, <flags>, <output>: the compile and link of one program.
top_cc = $(TOP_CC) $(TOP_ARCH) -mno-relax -nostdlib -nostartfiles -Wl,--no-warn-rwx-segments \
  -Idv/core/sw -I$(TOP_CASES) -DCORE_ID=$2 -DSPM_OWN=$(call top_spm_own,$1,$2) \
  -DSPM_SHARED=$(call top_shared,$1) -DFAB_RES=$(call top_fab_res,$1,$2) \
  -DAMO_N=$(TOP_AMO_N) $4 -T $(TOP_DV)/sw/top_link.ld \
  -Wl,--defsym=FABRIC_ORIGIN=$(call top_fab,$1,$2) \
  -Wl,--defsym=SPM_ORIGIN=$(call top_spm_own,$1,$2) \
  -Wl,--defsym=SPM_LENGTH=$(call top_region,$1) dv/core/sw/crt0.S $3 -o $5

# top_prog_rules <preset>, <core>, <set>, <source>, <flags>, <reference flags>: the program of
# one core in one set, its image and Spike's trace. With <reference flags>, Spike runs a second
# build (core<i>.ref.elf, the same source with those flags added): for a program whose
# reference run must do itself what the test bench does for the core. Its symbols must be the
# core build's, at the same addresses, or the build fails.
define top_prog_rules
$(TOP_BUILD)/p$1/$3/core$2.elf: $4 $(TOP_PROG_DEPS)
	@mkdir -p $$(@D)
	$(call top_cc,$1,$2,$4,$5,$$@)

$(TOP_BUILD)/p$1/$3/core$2.ref.elf: $(TOP_BUILD)/p$1/$3/core$2.elf
	$(call top_cc,$1,$2,$4,$5 $6,$$@)
	@cmp -s <($(TOP_NM) $$<) <($(TOP_NM) $$@) || { rm -f $$@; \
	  echo "FAIL: $$@: symbols differ from $$<"; exit 1; }

$(TOP_BUILD)/p$1/$3/core$2.img: $(TOP_BUILD)/p$1/$3/core$2.elf dv/core/scripts/elf2hex.py
	$(TOP_PYTHON) dv/core/scripts/elf2hex.py $$< $(TOP_BUILD)/p$1/$3/core$2
	@touch $$@

$(TOP_BUILD)/p$1/$3/core$2.exp: $(TOP_BUILD)/p$1/$3/core$2$(if $6,.ref).elf \
                                dv/core/scripts/spike_run.py $(TOP_DTS_$1)
	$(TOP_PYTHON) dv/core/scripts/spike_run.py $$< $$@ --spike $(TOP_SPIKE) \
	  --cache $(TOP_BUILD)/spike$1 --dts $(TOP_DTS_$1) --pmpregions $(TOP_PMP_$1)
endef

# top_prog_set <set>, <preset>, <sources, one per core in core order>, <flags>,
# <reference flags>: the rules of every core's program in one set.
top_prog_set = $(foreach p,$(join $(TOP_CORES_$2),$(addprefix :,$3)),$(eval $(call \
                 top_prog_rules,$2,$(word 1,$(subst :, ,$p)),$1,$(word 2,$(subst :, ,$p)),$4,$5)))

top_all = $(foreach c,$(TOP_CORES_$2),$(TOP_CASES)/$1)

$(foreach p,0 1,$(call top_prog_set,prog,$p,$(call top_all,top_prog.S,$p)))
# matmul: the performance kernel on every core; board-mgmt's own region (SPM/8 = 512 bytes)
# holds three 6x6 matrices, not 24x24.
$(call top_prog_set,matmul,0,$(call top_all,top_matmul.c,0),$(TOP_CFLAGS))
$(call top_prog_set,matmul,1,$(call top_all,top_matmul.c,1),$(TOP_CFLAGS) -DMAT_N=6)
$(foreach p,0 1,$(call top_prog_set,faults,$p,$(call top_all,top_faults.S,$p)))
$(foreach p,0 1,$(call top_prog_set,fencei,$p,$(call top_all,top_fencei.S,$p),,-DTOP_SPIKE_REF))

# top_progs <preset>, <set>: the programs of a set; top_deps: with the test bench
top_progs = $(foreach c,$(TOP_CORES_$1),$(TOP_BUILD)/p$1/$2/core$c.img \
              $(TOP_BUILD)/p$1/$2/core$c.exp)
top_deps = $(TOP_BUILD)/p$1/sim/Vtb_top $(call top_progs,$1,$2)

# The test bench of each Preset, built first by `make test` (Makefile, test_bench, TEST_FIRST):
# the longest build, and every top-level test waits for it.
$(foreach p,0 1,$(eval $(call test_bench,top_p$p,$(TOP_BUILD)/.build$p.lock, \
  $(TOP_BUILD)/p$p/sim/Vtb_top,$$(TOP_TESTS_$p))))
TEST_FIRST += bench-top_p0 bench-top_p1

# top_test <name>, <preset>, <plusargs>, <program set (default prog)>: builds and runs one test
# with its own seed and log folder, where the run also writes its functional coverage
# (coverage.dat). The programs build under one lock per Preset and set (the tests of a set
# share them), the test bench under one lock per Preset, so that the sets build in parallel
# with each other and with the test bench.
define top_test
TESTS += top_$1
TOP_TESTS_$2 += top_$1
test_top_$1: FORCE
	@mkdir -p $(TOP_BUILD)/run/$1
	@flock $(TOP_BUILD)/.prog$2_$(or $4,prog).lock $(MAKE) --no-print-directory \
	  $$(call top_progs,$2,$(or $4,prog))
	@flock $(TOP_BUILD)/.build$2.lock $(MAKE) --no-print-directory $(TOP_BUILD)/p$2/sim/Vtb_top
	$(TOP_BUILD)/p$2/sim/Vtb_top $(VRUNFLAGS) +prog=$(TOP_BUILD)/p$2/$(or $4,prog) \
	  +out=$(TOP_BUILD)/run/$1 +amo_n=$(TOP_AMO_N) \
	  +verilator+coverage+file+$(TOP_BUILD)/run/$1/coverage.dat $3
endef

$(eval $(call top_test,smoke,0,+test=smoke +seed=1))
$(eval $(call top_test,smoke_bm,1,+test=smoke +seed=2))
$(eval $(call top_test,host,0,+test=host +seed=3))
$(eval $(call top_test,host_bm,1,+test=host +seed=4))
$(eval $(call top_test,reset,0,+test=reset +seed=5))
$(eval $(call top_test,reset_bm,1,+test=reset +seed=6))
$(eval $(call top_test,matmul,0,+test=matmul +seed=41 +cycles=400000,matmul))
$(eval $(call top_test,matmul_bm,1,+test=matmul +seed=42,matmul))
$(eval $(call top_test,faults,0,+test=faults +seed=43,faults))
$(eval $(call top_test,faults_bm,1,+test=faults +seed=44,faults))
$(eval $(call top_test,fencei,0,+test=fencei +seed=45,fencei))
$(eval $(call top_test,fencei_bm,1,+test=fencei +seed=46,fencei))

# The matrix-multiply measurement: runs top_matmul and prints its figure lines (IPC per core and
# over six cores, bank-conflict stall cycles); fails where top_matmul fails.
.PHONY: perf_top_matmul
perf_top_matmul: FORCE
	@mkdir -p $(TOP_BUILD)/run/matmul
	@$(MAKE) --no-print-directory test_top_matmul > $(TOP_BUILD)/run/matmul/perf.log 2>&1; \
	  rc=$$?; grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/matmul/perf.log; exit $$rc

# The functional coverage of every top-level run in $(TOP_BUILD)/run, merged into
# $(TOP_BUILD)/coverage_top.dat, with the count of covergroup bins hit (no pass or fail on it).
TOP_COV ?= verilator_coverage
.PHONY: cov_top
cov_top: FORCE
	@ls $(TOP_BUILD)/run/*/coverage.dat > /dev/null 2>&1 || { \
	  echo "FAIL: no top-level run has written a coverage file in $(TOP_BUILD)/run"; exit 1; }
	$(TOP_COV) -write $(TOP_BUILD)/coverage_top.dat $(TOP_BUILD)/run/*/coverage.dat
	@awk '/^C .*__vlAnonCG_cg_/ { n++; if ($$NF > 0) h++ } \
	  END { printf "top-level covergroup bins: %d of %d hit\n", h, n }' \
	  $(TOP_BUILD)/coverage_top.dat

# Grouping and upset tests (redundancy unit at the top level): every pair in dual mode, every
# triple in triple mode, an upset triple (output bundle and register file), an upset pair (a
# backup-report bit at flow-offload, a data request address at board-mgmt), the mode registers.
$(eval $(call top_test,group_pairs,0,+test=group_pairs +seed=51))
$(eval $(call top_test,group_pairs_bm,1,+test=group_pairs +seed=52))
$(eval $(call top_test,group_triples,0,+test=group_triples +seed=53))
$(eval $(call top_test,group_triples_bm,1,+test=group_triples +seed=54))
$(eval $(call top_test,upset_triple,0,+test=upset_triple +seed=55))
$(eval $(call top_test,upset_triple_bm,1,+test=upset_triple +seed=56))
$(eval $(call top_test,upset_pair,0,+test=upset_pair +seed=57 +upset_field=full))
$(eval $(call top_test,upset_pair_bm,1,+test=upset_pair +seed=58 +upset_field=req))
$(eval $(call top_test,hmr_modes,0,+test=hmr_modes +seed=59))
$(eval $(call top_test,hmr_modes_bm,1,+test=hmr_modes +seed=60))

# Register walk (cluster model): every register of every present page from the host, cores
# idle, then a run of the programs and a read-only pass.
$(eval $(call top_test,regs,0,+test=regs +seed=7 +cycles=600000))
$(eval $(call top_test,regs_bm,1,+test=regs +seed=8 +cycles=600000))


# Grouped fetches on a shared L1 miss: every core runs top_shared_miss.S, whose shared code
# section is linked at one address in core 0's window for every core (the same bytes in every
# image); a triple (flow-offload) or a pair (board-mgmt) with core 0 as its main core runs
# beside independent cores, under a longer memory latency and more backpressure.
TOP_SHARED_CODE := -Wl,--section-start=.shared_code=0x80004000
$(foreach p,0 1,$(call top_prog_set,shared_miss,$p,$(call top_all,top_shared_miss.S,$p), \
  $(TOP_SHARED_CODE)))
$(eval $(call top_test,shared_miss,0,+test=shared_miss +seed=61 +mem_lat_max=40 \
  +mem_ready_pct=60,shared_miss))
$(eval $(call top_test,shared_miss_bm,1,+test=shared_miss +seed=62 +mem_lat_max=40 \
  +mem_ready_pct=60,shared_miss))

# Peripheral registers from the cores: every core runs top_periph.S (register reads through the
# core view before and after the workload, faults at register holes and absent pages). Spike
# runs the reference build (TOP_SPIKE_REF), whose register-read routine of the same size puts
# the expected values into the registers; the test bench leaves that routine out of the
# comparison. TOP_BOARD_MGMT selects the board-mgmt configuration's expected values.
$(call top_prog_set,periph,0,$(call top_all,top_periph.S,0),,-DTOP_SPIKE_REF)
$(call top_prog_set,periph,1,$(call top_all,top_periph.S,1),-DTOP_BOARD_MGMT,-DTOP_SPIKE_REF)
$(eval $(call top_test,periph,0,+test=periph +seed=71,periph))
$(eval $(call top_test,periph_bm,1,+test=periph +seed=72,periph))

# top_sw_prog_set <set>, <preset>, <flags>, <source>: the programs of a set whose source links
# with the software's start code (sw/boot.S, sw/split_lock.S) instead of the test start code.
# Spike does not run them (the helper interrupt and the redundancy unit's registers are outside
# Spike's platform): each .exp is empty and the test compares no trace.
TOP_SW_DEPS := sw/boot.S sw/split_lock.S sw/dl_cluster_regs.h $(TOP_DV)/sw/top_link.ld \
               $(TOP_CASES)/top_sl_kept.h

# top_sw_prog_rules <preset>, <core>, <set>, <flags>, <source>
define top_sw_prog_rules
$(TOP_BUILD)/p$1/$3/core$2.elf: $5 $(TOP_SW_DEPS)
	@mkdir -p $$(@D)
	$(TOP_CC) $(TOP_ARCH) -mno-relax -nostdlib -nostartfiles -Wl,--no-warn-rwx-segments -Isw \
	  -DCORE_ID=$2 -DNUM_CORES=$(words $(TOP_CORES_$1)) -DSPM_OWN=$(call top_spm_own,$1,$2) \
	  -DSPM_REGION=$(call top_region,$1) $4 -T $(TOP_DV)/sw/top_link.ld \
	  -Wl,--defsym=FABRIC_ORIGIN=$(call top_fab,$1,$2) \
	  -Wl,--defsym=SPM_ORIGIN=$(call top_spm_own,$1,$2) \
	  -Wl,--defsym=SPM_LENGTH=$(call top_region,$1) $5 sw/boot.S \
	  sw/split_lock.S -o $$@

$(TOP_BUILD)/p$1/$3/core$2.img: $(TOP_BUILD)/p$1/$3/core$2.elf dv/core/scripts/elf2hex.py
	$(TOP_PYTHON) dv/core/scripts/elf2hex.py $$< $(TOP_BUILD)/p$1/$3/core$2
	@touch $$@

$(TOP_BUILD)/p$1/$3/core$2.exp: $(TOP_BUILD)/p$1/$3/core$2.elf
	@: > $$@
endef

top_sw_prog_set = $(foreach c,$(TOP_CORES_$2),$(eval $(call \
                    top_sw_prog_rules,$2,$c,$1,$3,$4)))

# Top-level tests of the later units, one file per unit (dv/top/tests_<unit>.mk), with the same
# top_test and top_prog_set rules.
include $(sort $(wildcard dv/top/tests_*.mk))

# Order in `make test` (Makefile, TEST_LATE): the top-level tests after the unit tests, whose
# benches build sooner; the longest first (the watchdog runs of failing tests among them), then
# board-mgmt's tests (its bench builds sooner), then flow-offload's.
TEST_LATE += top_matmul top_sl_barrier_dma top_debug_held top_regs top_matmul_bm \
             top_sl_barrier_dma_bm top_debug_held_bm top_regs_bm $(TOP_TESTS_1) $(TOP_TESTS_0)
