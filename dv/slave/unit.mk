# Slave port (dl_fabric_slv), data router, register crossbar and cluster control: unit tests.
# Each bench is one Verilator --binary build per preset in $(BUILD)/slave_dv/<bench>_p<Preset>/;
# each test is a run of it with its own plusargs and fixed seed. The test plan is
# doc/test_plan_slave.rst.
SLAVE_DV      := dv/slave
SLAVE_DV_BASE := $(BUILD)/slave_dv
# The benches' clocks have run-time periods: no zero delay is ever scheduled.
SLAVE_VFLAGS  := $(VFLAGS) --no-sched-zero-delay
SLAVE_AGENT_DEPS := $(wildcard dv/agents/axi_master/*.sv dv/agents/axi_master/*.svh \
                    dv/agents/axi/dl_axi_if.sv dv/common/*.sv dv/common/*.svh rtl/pkg/*.sv \
                    rtl/include/*.svh rtl/common/*.sv)

# ---------------------------------------------------------------------------------------------
# tb_slave_port: dl_fabric_slv with the lane model or dl_spm, and the register model
# ---------------------------------------------------------------------------------------------

SLAVE_PORT_DEPS := $(SLAVE_AGENT_DEPS) $(wildcard rtl/fabric/dl_fabric_slv*.sv \
                   rtl/interconnect/*.sv $(SLAVE_DV)/slv_*.sv $(SLAVE_DV)/slv_*.svh) \
                   $(SLAVE_DV)/tb_slave_port.sv $(SLAVE_DV)/tb_slave_port.f

# Register pages with a target (the port's PagePresent): flow-offload the default 0x01FF;
# board-mgmt 0xBFFF, every page but 0xE, so that the alias page 0xF is marked present and must
# still answer DECERR.
SLAVE_PAGES_0 := 511
SLAVE_PAGES_1 := 49151

# Flow-offload's port bench at VOPT_FAST: in `make test` its fourteen tests took 225 s of
# processor time at -O0 and 50 s at -O2, its build 84 s more (board-mgmt's four run 20 s: -O0).
SLAVE_VOPT_0 := $(VOPT_FAST)
$(SLAVE_DV_BASE)/port_p%/Vtb_slave_port: $(SLAVE_PORT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(SLAVE_VFLAGS) $(SLAVE_VOPT_$*) --binary --quiet-stats --Mdir $(@D) \
	  --top-module tb_slave_port \
	  -GPreset=$* -GPagePresent=$(SLAVE_PAGES_$*) -f $(SLAVE_DV)/tb_slave_port.f \
	  -o Vtb_slave_port > $(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; exit 1; }

# test name: preset, plusargs
SLAVE_PORT_TESTS := random random_bp random_spm random_slow_fabric random_fast_fabric errors \
                    reset perf_write perf_read random_bm random_bm_spm cross4k cross4k_bp \
                    cross4k_bm push push_bp push_bm perf_push
SLAVE_P_random             := 0
SLAVE_ARGS_random          := +test=random +seed=101 +bursts=3000
# heavy backpressure on every channel: AW/W/AR gaps, B/R ready, lane grants, register ready,
# several bursts per ID, a small range so that reads and writes meet the same words
SLAVE_P_random_bp          := 0
SLAVE_ARGS_random_bp       := +test=random +seed=102 +bursts=2000 +spm_span=8192 +gap_pct=50 \
                              +ready_pct=25 +gnt_pct=30 +stall_pct=6 +reg_ready_pct=30 \
                              +reg_busy_ready_pct=50 +reg_lat_max=12
# the real scratchpad on the lanes; the range is written first and read back at the end
SLAVE_P_random_spm         := 0
SLAVE_ARGS_random_spm      := +test=random +seed=103 +bursts=2000 +use_spm=1 +spm_span=16384
# clock ratios: fabric slower than the core (300 MHz), and much faster (1 GHz)
SLAVE_P_random_slow_fabric := 0
SLAVE_ARGS_random_slow_fabric := +test=random +seed=104 +bursts=1500 +fab_ps=3333 +core_ps=2500
SLAVE_P_random_fast_fabric := 0
SLAVE_ARGS_random_fast_fabric := +test=random +seed=105 +bursts=1500 +fab_ps=1000 +core_ps=2500 \
                              +ready_pct=50
# mostly DECERR and SLVERR bursts mixed with good ones
SLAVE_P_errors             := 0
SLAVE_ARGS_errors          := +test=random +seed=106 +bursts=2000 +hole_pct=30 +type_pct=30 \
                              +reg_pct=20 +max_len=31
# resets of both domains under traffic
SLAVE_P_reset              := 0
SLAVE_ARGS_reset           := +test=random +seed=107 +bursts=2500 +resets=8 +spm_span=16384
# throughput of long INCR bursts into dl_spm at 500/400 MHz, no gaps and no backpressure
SLAVE_PERF_ARGS            := +test=perf +use_spm=1 +gap_pct=0 +ready_pct=100
SLAVE_P_perf_write         := 0
SLAVE_ARGS_perf_write      := $(SLAVE_PERF_ARGS) +seed=108 +perf_dir=write
SLAVE_P_perf_read          := 0
SLAVE_ARGS_perf_read       := $(SLAVE_PERF_ARGS) +seed=109 +perf_dir=read
# board-mgmt: 4 KiB scratchpad
SLAVE_P_random_bm          := 1
SLAVE_ARGS_random_bm       := +test=random +seed=110 +bursts=2000 +resets=2
SLAVE_P_random_bm_spm      := 1
SLAVE_ARGS_random_bm_spm   := +test=random +seed=111 +bursts=1500 +use_spm=1
# 4 KiB rule: a quarter of the bursts start near a 4 KiB boundary of the scratchpad, a register
# page or a hole; most cross it (SLVERR on every beat, nothing written; DECERR for a hole), some
# end exactly at it. With backpressure, and at board-mgmt, whose scratchpad is one page.
SLAVE_P_cross4k            := 0
SLAVE_ARGS_cross4k         := +test=random +seed=112 +bursts=2000 +cross_pct=25
SLAVE_P_cross4k_bp         := 0
SLAVE_ARGS_cross4k_bp      := +test=random +seed=113 +bursts=1500 +cross_pct=25 +gap_pct=50 \
                              +ready_pct=25 +gnt_pct=30 +stall_pct=6 +reg_ready_pct=30
SLAVE_P_cross4k_bm         := 1
SLAVE_ARGS_cross4k_bm      := +test=random +seed=114 +bursts=1500 +cross_pct=25

# Work-queue push page: a third of the bursts go to it (full 64-bit beats, narrow beats, missing
# strobes, reads), mixed with the other kinds and with 4 KiB crossings; the push model drops a
# tenth of the pushes. With backpressure and resets, and at board-mgmt.
SLAVE_P_push               := 0
SLAVE_ARGS_push            := +test=random +seed=115 +bursts=2000 +push_pct=33 +cross_pct=5
SLAVE_P_push_bp            := 0
SLAVE_ARGS_push_bp         := +test=random +seed=116 +bursts=1500 +push_pct=33 +gap_pct=50 \
                              +ready_pct=25 +gnt_pct=30 +push_ready_pct=20 +push_err_pct=30 \
                              +resets=4
SLAVE_P_push_bm            := 1
SLAVE_ARGS_push_bm         := +test=random +seed=117 +bursts=1500 +push_pct=33 +cross_pct=5
# push throughput: back-to-back 256-beat push bursts, no gaps, push port always ready
SLAVE_P_perf_push          := 0
SLAVE_ARGS_perf_push       := $(SLAVE_PERF_ARGS) +seed=118 +perf_dir=push +push_ready_pct=100 \
                              +push_err_pct=0 +gnt_pct=100 +stall_pct=0

# `make test` runs each test in its own make: the build is made under a lock, so that tests
# sharing a binary build it once.
slave_build = @mkdir -p $(SLAVE_DV_BASE) && flock $(SLAVE_DV_BASE)/$(notdir $(patsubst %/,%,$(dir \
              $1))).lock $(MAKE) --no-print-directory $1

$(foreach b,port units,$(foreach p,0 1,$(eval $(call test_bench,slave_$b_p$p, \
  $(SLAVE_DV_BASE)/$b_p$p.lock,$(SLAVE_DV_BASE)/$b_p$p/Vtb_slave_$b,slave_%))))

define slave_port_test_rule
test_slave_$1:
	$(call slave_build,$(SLAVE_DV_BASE)/port_p$(SLAVE_P_$1)/Vtb_slave_port)
	$(SLAVE_DV_BASE)/port_p$(SLAVE_P_$1)/Vtb_slave_port $(VRUNFLAGS) $(SLAVE_ARGS_$1)
endef
$(foreach t,$(SLAVE_PORT_TESTS),$(eval $(call slave_port_test_rule,$t)))

.PHONY: perf_slave_write perf_slave_read perf_slave_push
perf_slave_write: test_slave_perf_write
perf_slave_read: test_slave_perf_read
perf_slave_push: test_slave_perf_push

# ---------------------------------------------------------------------------------------------
# tb_slave_units: dl_data_router, dl_periph_xbar and dl_cluster_ctrl benches in one build,
# +bench=router|xbar|cctrl selects one
# ---------------------------------------------------------------------------------------------

SLAVE_UNITS_DEPS := $(SLAVE_AGENT_DEPS) rtl/interconnect/dl_data_router.sv \
                    rtl/interconnect/dl_periph_xbar.sv rtl/top/dl_cluster_ctrl.sv \
                    $(wildcard $(SLAVE_DV)/rt_*.sv $(SLAVE_DV)/rt_*.svh $(SLAVE_DV)/xb_*.sv \
                    $(SLAVE_DV)/xb_*.svh $(SLAVE_DV)/cc_*.sv $(SLAVE_DV)/cc_*.svh) \
                    $(SLAVE_DV)/tb_data_router.sv $(SLAVE_DV)/tb_periph_xbar.sv \
                    $(SLAVE_DV)/tb_cluster_ctrl.sv $(SLAVE_DV)/tb_slave_units.sv \
                    $(SLAVE_DV)/tb_slave_units.f

$(SLAVE_DV_BASE)/units_p%/Vtb_slave_units: $(SLAVE_UNITS_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(SLAVE_VFLAGS) --binary --quiet-stats --Mdir $(@D) --top-module tb_slave_units \
	  -GPreset=$* -f $(SLAVE_DV)/tb_slave_units.f -o Vtb_slave_units > $(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; exit 1; }

SLAVE_UNIT_TESTS := router router_bp router_bm xbar xbar_bm cctrl cctrl_bm cctrl_ro_write
SLAVE_P_router         := 0
SLAVE_ARGS_router      := +bench=router +seed=201
# rare grants and long waits downstream, frequent cancels
SLAVE_P_router_bp      := 0
SLAVE_ARGS_router_bp   := +bench=router +seed=202 +spm_gnt_pct=20 +reg_ready_pct=15 \
                          +fab_gnt_pct=10 +cancel_pct=40
SLAVE_P_router_bm      := 1
SLAVE_ARGS_router_bm   := +bench=router +seed=203
SLAVE_P_xbar           := 0
SLAVE_ARGS_xbar        := +bench=xbar +seed=211
SLAVE_P_xbar_bm        := 1
SLAVE_ARGS_xbar_bm     := +bench=xbar +seed=212
SLAVE_P_cctrl          := 0
SLAVE_ARGS_cctrl       := +bench=cctrl +seed=221
SLAVE_P_cctrl_bm       := 1
SLAVE_ARGS_cctrl_bm    := +bench=cctrl +seed=222
# writes to the RO registers too: the registers document gives errors only for offsets without
# a register, so a write to ID, VERSION, CONFIG0 or CONFIG1 must be ignored without err
SLAVE_P_cctrl_ro_write := 0
SLAVE_ARGS_cctrl_ro_write := +bench=cctrl +seed=223 +ro_writes=1

# The four binaries first, one of each kind per job slot, so that `make test -j2` builds them
# in parallel; then the rest.
SLAVE_FIRST := random router random_bm router_bm
TESTS += $(addprefix slave_,$(SLAVE_FIRST) \
           $(filter-out $(SLAVE_FIRST),$(SLAVE_PORT_TESTS) $(SLAVE_UNIT_TESTS)))

define slave_unit_test_rule
test_slave_$1:
	$(call slave_build,$(SLAVE_DV_BASE)/units_p$(SLAVE_P_$1)/Vtb_slave_units)
	$(SLAVE_DV_BASE)/units_p$(SLAVE_P_$1)/Vtb_slave_units $(VRUNFLAGS) $(SLAVE_ARGS_$1)
endef
$(foreach t,$(SLAVE_UNIT_TESTS),$(eval $(call slave_unit_test_rule,$t)))
