# DMA engine (dl_dma) unit tests: tb_dma (dl_dma with one AXI memory agent per channel's burst
# source on one memory image, the scratchpad port model on the DMA word ports, the register
# driver on the DMA page) and the C++ DMA model of dv/model/ over DPI. One Verilator build per
# preset in $(BUILD)/dma_dv/p<Preset>/, shared by the tests (a lock per binary); each test is a
# run with its own plusargs and fixed seed. `make perf_dma_unit` prints the unit-level
# throughput figures of both presets (the requirement's figure is `make perf_top_dma`), `make
# perf_dma_stream` those of a stream of short descriptors on one channel.

DMA_DV       := dv/dma
DMA_DV_BUILD := $(BUILD)/dma_dv
# the DMA model (dma_page.cc belongs to the cluster model)
DMA_DV_MODEL := dv/model/dma_dpi.cc dv/model/dma_fabric_image.cc dv/model/dma_model.cc
DMA_DV_RTL   := -f rtl/dma/dma.f $(if $(shell grep -s tech_models.f rtl/dma/dma.f),,\
                  -f rtl/common/tech_models.f)
DMA_DV_TB    := -Idv/common -Idv/agents/axi -I$(DMA_DV) dv/common/dl_common_tb_pkg.sv \
                dv/agents/axi/dl_axi_if.sv dv/agents/axi/dl_axi_agent_pkg.sv \
                dv/agents/axi/dl_axi_tb_bridge.sv dv/assertions/dl_axi_master_checker.sv \
                $(DMA_DV)/dma_spm_if.sv $(DMA_DV)/dma_reg_if.sv $(DMA_DV)/dma_ctrl_if.sv \
                $(DMA_DV)/dma_tb_pkg.sv $(DMA_DV)/tb_dma.sv
DMA_DV_DEPS  := $(wildcard rtl/dma/*.sv rtl/dma/*.f rtl/common/*.sv rtl/pkg/*.sv \
                  $(DMA_DV)/*.sv $(DMA_DV)/*.svh dv/agents/axi/*.sv dv/agents/axi/*.svh \
                  dv/model/*.h) $(DMA_DV_MODEL) dv/assertions/dl_axi_master_checker.sv \
                dv/common/dl_tb_report.svh

$(DMA_DV_BUILD)/p%/Vtb_dma: $(DMA_DV_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $(@D) --top-module tb_dma \
	  -GPreset=$* $(DMA_DV_RTL) $(DMA_DV_TB) -CFLAGS -I$(CURDIR)/dv/model $(VOPT_FAST) \
	  $(DMA_DV_MODEL) -o Vtb_dma

# test name: preset, plusargs (descriptors over all channels, a fixed seed each)
DMA_DV_TESTS := random random_bm small small_bm twod twod_bm bp bp_bm errors errors_bm \
                abort abort_bm reset reset_bm chaos chaos_bm regs regs_bm perf perf_bm urgent \
                tails tails_bm stream stream_bm stream_abort stream_abort_bm overlap_err \
                overlap_err_bm stream_perf stream_perf_bm
DMA_P_random       := 0
DMA_ARGS_random    := +test=random +seed=801 +descs=1500
DMA_P_random_bm    := 1
DMA_ARGS_random_bm := +test=random +seed=802 +descs=800
DMA_P_small        := 0
DMA_ARGS_small     := +test=small +seed=803 +descs=1200
DMA_P_small_bm     := 1
DMA_ARGS_small_bm  := +test=small +seed=804 +descs=600
DMA_P_twod         := 0
DMA_ARGS_twod      := +test=twod +seed=805 +descs=600
DMA_P_twod_bm      := 1
DMA_ARGS_twod_bm   := +test=twod +seed=806 +descs=300
DMA_P_tails        := 0
DMA_ARGS_tails     := +test=tails +seed=822 +descs=400
DMA_P_tails_bm     := 1
DMA_ARGS_tails_bm  := +test=tails +seed=823 +descs=250
DMA_P_bp           := 0
DMA_ARGS_bp        := +test=bp +seed=807 +descs=400
DMA_P_bp_bm        := 1
DMA_ARGS_bp_bm     := +test=bp +seed=808 +descs=250
DMA_P_errors       := 0
DMA_ARGS_errors    := +test=errors +seed=809 +descs=1000
DMA_P_errors_bm    := 1
DMA_ARGS_errors_bm := +test=errors +seed=810 +descs=600
DMA_P_abort        := 0
DMA_ARGS_abort     := +test=abort +seed=811 +descs=1000
DMA_P_abort_bm     := 1
DMA_ARGS_abort_bm  := +test=abort +seed=812 +descs=600
DMA_P_reset        := 0
DMA_ARGS_reset     := +test=reset +seed=813 +descs=800
DMA_P_reset_bm     := 1
DMA_ARGS_reset_bm  := +test=reset +seed=814 +descs=500
DMA_P_chaos        := 0
DMA_ARGS_chaos     := +test=chaos +seed=819 +descs=1000
DMA_P_chaos_bm     := 1
DMA_ARGS_chaos_bm  := +test=chaos +seed=820 +descs=600
DMA_P_regs         := 0
DMA_ARGS_regs      := +test=regs +seed=815
DMA_P_regs_bm      := 1
DMA_ARGS_regs_bm   := +test=regs +seed=816
DMA_P_perf         := 0
DMA_ARGS_perf      := +test=perf +seed=817
DMA_P_perf_bm      := 1
DMA_ARGS_perf_bm   := +test=perf +seed=818
# two channels of different classes: flow-offload only
DMA_P_urgent       := 0
DMA_ARGS_urgent    := +test=urgent +seed=821
# streams of back-to-back 1D descriptors of 256 bytes (64 per channel), the same with an abort
# per channel, an error in the second of two overlapping descriptors, the stream's throughput
DMA_P_stream              := 0
DMA_ARGS_stream           := +test=stream +seed=824
DMA_P_stream_bm           := 1
DMA_ARGS_stream_bm        := +test=stream +seed=825
DMA_P_stream_abort        := 0
DMA_ARGS_stream_abort     := +test=stream_abort +seed=826
DMA_P_stream_abort_bm     := 1
DMA_ARGS_stream_abort_bm  := +test=stream_abort +seed=827
DMA_P_overlap_err         := 0
DMA_ARGS_overlap_err      := +test=overlap_err +seed=828
DMA_P_overlap_err_bm      := 1
DMA_ARGS_overlap_err_bm   := +test=overlap_err +seed=829
DMA_P_stream_perf         := 0
DMA_ARGS_stream_perf      := +test=stream_perf +seed=830
DMA_P_stream_perf_bm      := 1
DMA_ARGS_stream_perf_bm   := +test=stream_perf +seed=831

TESTS += $(addprefix dma_,$(DMA_DV_TESTS))

$(foreach p,0 1,$(eval $(call test_bench,dma_p$p,$(DMA_DV_BUILD)/.p$p.lock, \
  $(DMA_DV_BUILD)/p$p/Vtb_dma,dma_%)))

define dma_test_rule
test_dma_$1: FORCE
	@mkdir -p $(DMA_DV_BUILD)
	@flock $(DMA_DV_BUILD)/.p$(DMA_P_$1).lock $(MAKE) --no-print-directory \
	  $(DMA_DV_BUILD)/p$(DMA_P_$1)/Vtb_dma
	$(DMA_DV_BUILD)/p$(DMA_P_$1)/Vtb_dma $(VRUNFLAGS) $(DMA_ARGS_$1)
endef
$(foreach t,$(DMA_DV_TESTS),$(eval $(call dma_test_rule,$t)))

# Unit-level throughput of both presets: the FIGURE lines and the verdict.
.PHONY: perf_dma_unit perf_dma_stream
perf_dma_unit: FORCE
	@mkdir -p $(DMA_DV_BUILD); rc=0; for t in perf perf_bm; do \
	  $(MAKE) --no-print-directory test_dma_$$t > $(DMA_DV_BUILD)/perf_$$t.log 2>&1 || rc=1; \
	  grep -E '^(FIGURE|PASS|FAIL)' $(DMA_DV_BUILD)/perf_$$t.log || rc=1; \
	done; exit $$rc

# Throughput of a stream of 64 descriptors of 256 bytes on one channel, both presets, in words
# per core cycle: the FIGURE lines and the verdict.
perf_dma_stream: FORCE
	@mkdir -p $(DMA_DV_BUILD); rc=0; for t in stream_perf stream_perf_bm; do \
	  $(MAKE) --no-print-directory test_dma_$$t > $(DMA_DV_BUILD)/perf_$$t.log 2>&1 || rc=1; \
	  grep -E '^(FIGURE|PASS|FAIL)' $(DMA_DV_BUILD)/perf_$$t.log || rc=1; \
	done; exit $$rc
