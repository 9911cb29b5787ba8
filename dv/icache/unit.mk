# Instruction cache and fabric master: the lint tops, then the instruction-path unit tests.
LINT_UNIT_TOPS += dl_l0_lint dl_l1_lint
LINT_FILES_dl_l0_lint := rtl/icache/icache.f rtl/common/tech_models.f
LINT_FILES_dl_l1_lint := rtl/icache/icache.f rtl/common/tech_models.f
LINT_UNIT_TOPS += dl_fabric_mst_lint
LINT_FILES_dl_fabric_mst_lint := rtl/fabric/fabric_mst.f

# Instruction-path unit tests: tb_icache (dl_l1 with Cfg.NumCores dl_l0, the refill port served
# by the AXI memory agent), one Verilator build per preset in $(BUILD)/icache_dv/p<Preset>/,
# each test a run of it with its own plusargs and seed.
ICACHE_DV     := dv/icache
AXI_AGENT_DV  := dv/agents/axi
ICACHE_DV_RTL := -f rtl/icache/icache.f -f rtl/common/tech_models.f
ICACHE_DV_TB  := -Idv/common -I$(AXI_AGENT_DV) -I$(ICACHE_DV) dv/common/dl_common_tb_pkg.sv \
                 $(AXI_AGENT_DV)/dl_axi_if.sv $(AXI_AGENT_DV)/dl_axi_agent_pkg.sv \
                 $(AXI_AGENT_DV)/dl_axi_tb_bridge.sv dv/assertions/dl_axi_master_checker.sv \
                 $(ICACHE_DV)/ic_fetch_if.sv $(ICACHE_DV)/ic_ctrl_if.sv $(ICACHE_DV)/ic_tb_pkg.sv \
                 $(ICACHE_DV)/tb_icache.sv
ICACHE_DV_DEPS := $(wildcard rtl/icache/*.sv rtl/common/*.sv rtl/pkg/*.sv $(ICACHE_DV)/*.sv \
                  $(ICACHE_DV)/*.svh $(AXI_AGENT_DV)/*.sv $(AXI_AGENT_DV)/*.svh) \
                  dv/assertions/dl_axi_master_checker.sv

$(BUILD)/icache_dv/p%/Vtb_icache: $(ICACHE_DV_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(@D) --top-module tb_icache \
	  -GPreset=$* $(ICACHE_DV_RTL) $(ICACHE_DV_TB) -o Vtb_icache

# test name: preset, plusargs
ICACHE_TESTS := random random_bp random_inval random_bm random_bm_inval merge merge_bm err err_bm \
                perf_loop perf_miss perf_loop_bm perf_miss_bm alloc_order alloc_order_bm \
                hit_refill hit_refill_bm cwf cwf_bm cwf_merge cwf_merge_bm cwf_err cwf_err_bm \
                fencei_refill fencei_refill_bm
ICACHE_P_random          := 0
ICACHE_ARGS_random       := +test=random +seed=11
# heavy backpressure and long latency on every AXI channel, beat interleaving across IDs
ICACHE_P_random_bp       := 0
ICACHE_ARGS_random_bp    := +test=random +seed=12 +ready_pct=30 +gap_pct=60 +lat_max=80 \
                            +interleave_pct=60 +cycles=15000
# frequent image changes, invalidates and resets, a small code region (many stale hazards)
ICACHE_P_random_inval    := 0
ICACHE_ARGS_random_inval := +test=random +seed=13 +change_ppm=5000 +flush_ppm=2000 \
                            +inval_ppm=1000 +reset_ppm=300 +code_bytes=4096 +cycles=15000
ICACHE_P_random_bm       := 1
ICACHE_ARGS_random_bm    := +test=random +seed=14
ICACHE_P_random_bm_inval := 1
ICACHE_ARGS_random_bm_inval := +test=random +seed=15 +change_ppm=5000 +flush_ppm=2000 \
                            +inval_ppm=1000 +reset_ppm=300 +code_bytes=1024 +ready_pct=40
ICACHE_P_merge           := 0
ICACHE_ARGS_merge        := +test=merge +seed=21
ICACHE_P_merge_bm        := 1
ICACHE_ARGS_merge_bm     := +test=merge +seed=22
ICACHE_P_err             := 0
ICACHE_ARGS_err          := +test=err +seed=31
ICACHE_P_err_bm          := 1
ICACHE_ARGS_err_bm       := +test=err +seed=32
ICACHE_P_perf_loop       := 0
ICACHE_ARGS_perf_loop    := +test=perf_loop +seed=41
ICACHE_P_perf_miss       := 0
ICACHE_ARGS_perf_miss    := +test=perf_miss +seed=42
ICACHE_P_perf_loop_bm    := 1
ICACHE_ARGS_perf_loop_bm := +test=perf_loop +seed=43
ICACHE_P_perf_miss_bm    := 1
ICACHE_ARGS_perf_miss_bm := +test=perf_miss +seed=44
# misses waiting for an MSHR take them in the allocation order (demands first, oldest first)
ICACHE_P_alloc_order     := 0
ICACHE_ARGS_alloc_order  := +test=alloc_order +seed=45
ICACHE_P_alloc_order_bm  := 1
ICACHE_ARGS_alloc_order_bm := +test=alloc_order +seed=46
# hits during refills, critical beat first (a mid-line miss, merged misses at different
# beats, an R error), fence.i during a refill
ICACHE_P_hit_refill         := 0
ICACHE_ARGS_hit_refill      := +test=hit_refill +seed=47
ICACHE_P_hit_refill_bm      := 1
ICACHE_ARGS_hit_refill_bm   := +test=hit_refill +seed=48
ICACHE_P_cwf                := 0
ICACHE_ARGS_cwf             := +test=cwf +seed=49
ICACHE_P_cwf_bm             := 1
ICACHE_ARGS_cwf_bm          := +test=cwf +seed=50
ICACHE_P_cwf_merge          := 0
ICACHE_ARGS_cwf_merge       := +test=cwf_merge +seed=51
ICACHE_P_cwf_merge_bm       := 1
ICACHE_ARGS_cwf_merge_bm    := +test=cwf_merge +seed=52
ICACHE_P_cwf_err            := 0
ICACHE_ARGS_cwf_err         := +test=cwf_err +seed=53
ICACHE_P_cwf_err_bm         := 1
ICACHE_ARGS_cwf_err_bm      := +test=cwf_err +seed=54
ICACHE_P_fencei_refill      := 0
ICACHE_ARGS_fencei_refill   := +test=fencei_refill +seed=55
ICACHE_P_fencei_refill_bm   := 1
ICACHE_ARGS_fencei_refill_bm := +test=fencei_refill +seed=56

TESTS += $(addprefix icache_,$(ICACHE_TESTS))

# The tests of a preset share one binary; `make test` runs each test in a make of its own, so
# the build is serialized by a lock per binary.
$(foreach p,0 1,$(eval $(call test_bench,icache_p$p,$(BUILD)/icache_dv/.p$p.lock, \
  $(BUILD)/icache_dv/p$p/Vtb_icache,icache_%)))
define icache_test_rule
test_icache_$1: FORCE
	@mkdir -p $(BUILD)/icache_dv
	@flock $(BUILD)/icache_dv/.p$(ICACHE_P_$1).lock $(MAKE) --no-print-directory \
	  $(BUILD)/icache_dv/p$(ICACHE_P_$1)/Vtb_icache
	$(BUILD)/icache_dv/p$(ICACHE_P_$1)/Vtb_icache $(VRUNFLAGS) $(ICACHE_ARGS_$1)
endef
$(foreach t,$(ICACHE_TESTS),$(eval $(call icache_test_rule,$t)))

# Measurements: print the figure (and fail if the run's own checks fail).
.PHONY: perf_icache_loop perf_icache_miss
perf_icache_loop: test_icache_perf_loop
perf_icache_miss: test_icache_perf_miss

# Fabric master unit tests: tb_fabric_mst (dl_fabric_mst with every source driven, the master
# port served by the AXI memory agent in clk_fabric), one build per preset in
# $(BUILD)/icache_dv/fm_p<Preset>/.
FABRIC_MST_TB  := -Idv/common -I$(AXI_AGENT_DV) -I$(ICACHE_DV) dv/common/dl_common_tb_pkg.sv \
                  $(AXI_AGENT_DV)/dl_axi_if.sv $(AXI_AGENT_DV)/dl_axi_agent_pkg.sv \
                  $(AXI_AGENT_DV)/dl_axi_tb_bridge.sv $(AXI_AGENT_DV)/dl_axi_tb_mgr_bridge.sv \
                  dv/assertions/dl_axi_master_checker.sv $(ICACHE_DV)/fm_word_if.sv \
                  $(ICACHE_DV)/fm_reg_if.sv $(ICACHE_DV)/fm_tb_pkg.sv $(ICACHE_DV)/tb_fabric_mst.sv
FABRIC_MST_DEPS := $(wildcard rtl/fabric/dl_fabric_mst*.sv rtl/fabric/dl_fabric_word_src.sv \
                   rtl/fabric/dl_fabric_regulator.sv rtl/common/*.sv rtl/pkg/*.sv \
                   $(ICACHE_DV)/fm_*.sv $(ICACHE_DV)/fm_*.svh $(ICACHE_DV)/tb_fabric_mst.sv \
                   $(AXI_AGENT_DV)/*.sv $(AXI_AGENT_DV)/*.svh) dv/assertions/dl_axi_master_checker.sv

$(BUILD)/icache_dv/fm_p%/Vtb_fabric_mst: $(FABRIC_MST_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(@D) --top-module tb_fabric_mst \
	  -GPreset=$* -f rtl/fabric/fabric_mst.f $(FABRIC_MST_TB) -o Vtb_fabric_mst

# test name: preset, plusargs (clock periods in ps: 400/500 MHz unless given)
FABRIC_MST_TESTS := random random_slowfab random_fastfab random_ratio random_bm regs regs_bm \
                    arb arb_bm counters counters_bm counters_clear counters_clear_bm stream \
                    stream_bm
FABRIC_MST_P_random            := 0
FABRIC_MST_ARGS_random         := +test=random +seed=61
FABRIC_MST_P_random_slowfab    := 0
FABRIC_MST_ARGS_random_slowfab := +test=random +seed=62 +core_ps=2500 +fabric_ps=7300
FABRIC_MST_P_random_fastfab    := 0
FABRIC_MST_ARGS_random_fastfab := +test=random +seed=63 +core_ps=2500 +fabric_ps=1100
FABRIC_MST_P_random_ratio      := 0
FABRIC_MST_ARGS_random_ratio   := +test=random +seed=64 +core_ps=3100 +fabric_ps=2000 \
                                  +ready_pct=40 +rsp_ready_pct=40
FABRIC_MST_P_random_bm         := 1
FABRIC_MST_ARGS_random_bm      := +test=random +seed=65
FABRIC_MST_P_regs              := 0
FABRIC_MST_ARGS_regs           := +test=regs +seed=66
FABRIC_MST_P_regs_bm           := 1
FABRIC_MST_ARGS_regs_bm        := +test=regs +seed=67
FABRIC_MST_P_arb               := 0
FABRIC_MST_ARGS_arb            := +test=arb +seed=68
FABRIC_MST_P_arb_bm            := 1
FABRIC_MST_ARGS_arb_bm         := +test=arb +seed=69
FABRIC_MST_P_counters          := 0
FABRIC_MST_ARGS_counters       := +test=counters +seed=70
FABRIC_MST_P_counters_bm       := 1
FABRIC_MST_ARGS_counters_bm    := +test=counters +seed=71
# clears written while the sources request
FABRIC_MST_P_counters_clear    := 0
FABRIC_MST_ARGS_counters_clear := +test=counters_clear +seed=74
FABRIC_MST_P_counters_clear_bm    := 1
FABRIC_MST_ARGS_counters_clear_bm := +test=counters_clear +seed=75
FABRIC_MST_P_stream            := 0
FABRIC_MST_ARGS_stream         := +test=stream +seed=72
FABRIC_MST_P_stream_bm         := 1
FABRIC_MST_ARGS_stream_bm      := +test=stream +seed=73

TESTS += $(addprefix fabric_mst_,$(FABRIC_MST_TESTS))

$(foreach p,0 1,$(eval $(call test_bench,fabric_mst_p$p,$(BUILD)/icache_dv/.fm_p$p.lock, \
  $(BUILD)/icache_dv/fm_p$p/Vtb_fabric_mst,fabric_mst_%)))

define fabric_mst_test_rule
test_fabric_mst_$1: FORCE
	@mkdir -p $(BUILD)/icache_dv
	@flock $(BUILD)/icache_dv/.fm_p$(FABRIC_MST_P_$1).lock $(MAKE) --no-print-directory \
	  $(BUILD)/icache_dv/fm_p$(FABRIC_MST_P_$1)/Vtb_fabric_mst
	$(BUILD)/icache_dv/fm_p$(FABRIC_MST_P_$1)/Vtb_fabric_mst $(VRUNFLAGS) $(FABRIC_MST_ARGS_$1)
endef
$(foreach t,$(FABRIC_MST_TESTS),$(eval $(call fabric_mst_test_rule,$t)))

# Measurement: R and W beats per core cycle across the crossing at 400/500 MHz.
.PHONY: perf_fabric_stream
perf_fabric_stream: test_fabric_mst_stream
