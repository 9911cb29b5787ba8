# Synthesis and timing (make synth, make synth-<unit>) and layout (make pnr) of the unit tops on
# ASAP7 with the OpenROAD flow at $FLOW_HOME. Included by the top Makefile; outside the
# per-landing CI. doc/implementation.rst describes the flow, the constraints and the results.
#
#   make synth-<unit>   flow synthesis (Yosys, read_slang, slow corner) of lint/<unit>_lint.sv at
#                       Preset 0 (flow-offload), then OpenSTA with syn/constraints.sdc; report
#                       in $(BUILD)/syn/<unit>/report.txt, one summary line; fails on a missing
#                       netlist or report section, a flip-flop without a clock and negative
#                       setup slack
#   make sta-<unit>     the timing step alone, on the netlist of an earlier synth-<unit>
#   make synth-bm-<unit> the same at Preset 1 (board-mgmt), in $(BUILD)/syn-bm/<unit>/; make synth
#                       SYN_PRESET=1 runs every unit so (make synth-bm)
#   make synth          every unit top of the main configuration, one after the other; fails if
#                       any unit fails
#   make pnr            layout of the board-mgmt configuration (see below); not part of synth
#
# A unit's sources are its lint file list LINT_FILES_<unit>_lint (dv/<unit>/unit.mk) plus the
# wrapper; SYN_SOURCES_<unit> overrides that for a unit without a lint entry.

FLOW_HOME   ?= /opt/orfs/flow
STA         ?= sta
# Preset of make synth and synth-<unit>: 0 flow-offload, 1 board-mgmt (own build folder).
SYN_PRESET  ?= 0
SYN_BUILD   := $(BUILD)/syn$(if $(filter 1,$(SYN_PRESET)),-bm)
PNR_BUILD   := $(BUILD)/pnr
# Threads for the flow's OpenROAD steps: the machine is shared.
SYN_THREADS ?= 2

# The unit tops of the main configuration, each synthesized alone: the cluster top
# (lint/dl_cluster_lint.sv) is past what one flow run on this machine handles in reasonable
# time, so it is timed unit by unit. dl_core_frontend and dl_core_alu are parts of dl_core,
# timed alone as well so that their own budgets are visible.
SYN_UNITS ?= dl_core dl_spm dl_l1 dl_fabric_mst dl_core_frontend dl_hmr dl_fabric_slv \
             dl_periph_xbar dl_data_router dl_l0 dl_cluster_ctrl dl_core_alu
SYN_UNITS += dl_wq
SYN_UNITS += dl_recovery
SYN_UNITS += dl_event
SYN_UNITS += dl_dma
SYN_UNITS += dl_debug
SYN_UNITS += dl_fpu

syn_sources = $(or $(SYN_SOURCES_$1),$(LINT_FILES_$1_lint)) lint/$1_lint.sv
# abc maps for the unit's fastest clock: clk_fabric (2000 ps) where the unit has it.
SYN_FABRIC_UNITS := dl_fabric_mst dl_fabric_slv dl_debug dl_cluster
syn_abc_period = $(if $(filter $1,$(SYN_FABRIC_UNITS)),2000,2500)
# abc's area script for a unit where the flow's speed script does not finish in reasonable time
# (dl_l1: more than 25 minutes, its tag array is in flops); the area script maps for area, so
# its timing is, if anything, pessimistic.
SYN_ABC_AREA_UNITS ?= dl_l1
syn_abc_area = $(if $(filter $1,$(SYN_ABC_AREA_UNITS)),1,0)
syn_abc_text = $(if $(filter 1,$(call syn_abc_area,$1)),area,speed) script, \
               -D $(call syn_abc_period,$1) ps

# One flow run: $1 unit, $2 preset, $3 work folder, $4 flow target. The parent make's flags and
# variables are not passed on to the flow's make.
syn_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp NUM_CORES=$(SYN_THREADS) \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $3) \
  DL_UNIT=$1 DL_PRESET=$2 DL_SOURCES="$(call syn_sources,$1)" \
  DL_ABC_PERIOD=$(call syn_abc_period,$1) ABC_AREA=$(call syn_abc_area,$1) $4

.PHONY: synth synth-bm pnr

synth-bm:
	@$(MAKE) --no-print-directory synth SYN_PRESET=1

synth-bm-%: FORCE
	@$(MAKE) --no-print-directory synth-$* SYN_PRESET=1

synth:
	@[ -n "$(strip $(SYN_UNITS))" ] || { echo "synth: no unit in SYN_UNITS"; exit 1; }
	@fail=0; for u in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$u > /dev/null 2>&1 || fail=1; \
	  if [ -f $(SYN_BUILD)/$$u/summary.txt ]; then cat $(SYN_BUILD)/$$u/summary.txt; \
	  else echo "synth $$u: FAIL (no report; see $(SYN_BUILD)/$$u/synth.log)"; fi; \
	done; \
	[ $$fail = 0 ] && echo "synth: $(words $(SYN_UNITS)) unit tops met timing" \
	  || { echo "synth: FAIL"; exit 1; }

# The flow log goes to $(SYN_BUILD)/<unit>/synth.log; summary.txt is written only by a complete
# timing run, so a failure before it leaves none.
synth-%: FORCE
	@rm -rf $(SYN_BUILD)/$* && mkdir -p $(SYN_BUILD)/$*
	@echo "synth $*: flow synthesis (log $(SYN_BUILD)/$*/synth.log)"
	@$(call syn_flow,$*,$(SYN_PRESET),$(SYN_BUILD)/$*/flow,synth) > $(SYN_BUILD)/$*/synth.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/$*/synth.log; echo "synth $*: FAIL (flow synthesis)"; exit 1; }
	@$(call syn_sta,$*)

sta-%: FORCE
	@$(call syn_sta,$*)

# The timing step of unit $1: OpenSTA on the flow's netlist (log sta.log); fails without a
# summary line or when the summary does not end in OK.
syn_sta = rm -f $(SYN_BUILD)/$1/summary.txt $(SYN_BUILD)/$1/report.txt; \
  rc=0; SYN_UNIT=$1 SYN_TOP=$1_lint SYN_DIR=$(SYN_BUILD)/$1 \
  SYN_FLOW_DIR=$(SYN_BUILD)/$1/flow/results/asap7/$1/base \
  SYN_STAT=$(SYN_BUILD)/$1/flow/reports/asap7/$1/base/synth_stat.txt \
  SYN_SDC=syn/constraints.sdc FLOW_HOME=$(FLOW_HOME) SYN_PRESET=$(SYN_PRESET) \
  SYN_ABC="$(call syn_abc_text,$1)" \
  $(STA) -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/$1/sta.log 2>&1 || rc=$$?; \
  if [ -f $(SYN_BUILD)/$1/summary.txt ] && [ -s $(SYN_BUILD)/$1/report.txt ]; then \
    cat $(SYN_BUILD)/$1/summary.txt; \
  else grep -E 'FAIL|Error' $(SYN_BUILD)/$1/sta.log | tail -5; \
    echo "synth $1: FAIL (timing run, see $(SYN_BUILD)/$1/sta.log)"; exit 1; fi; \
  [ $$rc = 0 ] && grep -q ' OK$$' $(SYN_BUILD)/$1/summary.txt

# ---------------------------------------------------------------------------------------------
# pnr: the stock flow on the board-mgmt configuration (Preset 1), unit by unit from the same
# config and SDC, each in $(PNR_BUILD)/<unit>/. Long (hours): run one layout at a time, in the
# background, on a copy of main. PNR_UNITS lists the unit tops to lay out.
# ---------------------------------------------------------------------------------------------

# SYN_UNITS without dl_core_frontend and dl_core_alu, parts of dl_core laid out once inside it;
# smallest first by board-mgmt cells (the last six by their flow-offload cells).
PNR_UNITS ?= dl_data_router dl_cluster_ctrl dl_debug dl_periph_xbar dl_wq dl_fabric_slv \
             dl_event dl_l0 dl_fabric_mst dl_spm dl_hmr dl_l1 dl_recovery dl_dma dl_core

pnr:
	@[ -n "$(strip $(PNR_UNITS))" ] || { echo "pnr: no unit in PNR_UNITS"; exit 1; }
	@fail=0; for u in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$u || fail=1; \
	done; [ $$fail = 0 ] && echo "pnr: $(words $(PNR_UNITS)) unit tops routed and met timing" \
	  || { echo "pnr: FAIL"; exit 1; }

# The flow to finish (log $(PNR_BUILD)/<unit>/flow.log; a rerun continues from the flow's last
# result, rm -rf the folder for a fresh one), then syn/pnr_check.py on its reports: worst setup
# and hold slack at WC and BC (written by the flow hook syn/pnr_report.tcl), unrouted nets,
# router DRC violations, cells, area, utilization; one line, also in summary.txt.
pnr-%: FORCE
	@mkdir -p $(PNR_BUILD)/$*; echo "pnr $*: flow (log $(PNR_BUILD)/$*/flow.log)"; \
	  start=$$(date +%s); \
	  $(call syn_flow,$*,1,$(PNR_BUILD)/$*,finish) > $(PNR_BUILD)/$*/flow.log 2>&1 \
	  || { tail -20 $(PNR_BUILD)/$*/flow.log; echo "pnr $*: FAIL (flow)"; exit 1; }; \
	  python3 syn/pnr_check.py $* $(PNR_BUILD)/$* $$(( $$(date +%s) - start ))

# ---------------------------------------------------------------------------------------------
# gate-x: the board-mgmt cluster netlist of an earlier make synth-bm-dl_cluster, started from X
# in Icarus with the platform's RVT cell models, its empty.v and the macros' models
# (dv/gate/tb_gate_x.v); passes when every control output is known from the last reset cycle
# on. gate_ports.sv (Verilator) writes the port widths and control bit positions it needs.
# ---------------------------------------------------------------------------------------------

GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/syn-bm/dl_cluster/flow/results/asap7/dl_cluster/base/1_2_yosys.v
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
IVERILOG     ?= iverilog

.PHONY: gate-x
gate-x:
	@[ -f $(GATE_NETLIST) ] || { echo "gate-x: FAIL: no netlist $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@$(VERILATOR) --binary -Wno-lint -Wno-style -Irtl/include --Mdir $(GATE_BUILD)/ports \
	  --top-module gate_ports -f rtl/pkg/pkg.f dv/gate/gate_ports.sv -o Vgate_ports \
	  > $(GATE_BUILD)/ports.log 2>&1 && $(GATE_BUILD)/ports/Vgate_ports | grep '^`define' \
	  > $(GATE_BUILD)/gate_ports.vh
	@$(IVERILOG) -g2012 -I$(GATE_BUILD) -s tb_gate_x -o $(GATE_BUILD)/tb_gate_x.vvp \
	  dv/gate/tb_gate_x.v $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v \
	  $(wildcard rtl/common/tech/*.sv) $(GATE_NETLIST) > $(GATE_BUILD)/iverilog.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/iverilog.log; echo "gate-x: FAIL (compile)"; exit 1; }
	@vvp -n $(GATE_BUILD)/tb_gate_x.vvp > $(GATE_BUILD)/gate-x.log 2>&1; \
	  grep -E 'PASS|FAIL|unknown' $(GATE_BUILD)/gate-x.log | head -12; \
	  grep -q '^PASS' $(GATE_BUILD)/gate-x.log
