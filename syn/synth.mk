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
#   make synth          every unit top of the main configuration, one after the other; fails if
#                       any unit fails
#   make pnr            layout of the board-mgmt configuration (see below); not part of synth
#
# A unit's sources are its lint file list LINT_FILES_<unit>_lint (dv/<unit>/unit.mk) plus the
# wrapper; SYN_SOURCES_<unit> overrides that for a unit without a lint entry.

FLOW_HOME   ?= /opt/orfs/flow
STA         ?= sta
SYN_BUILD   := $(BUILD)/syn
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

.PHONY: synth pnr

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
	@$(call syn_flow,$*,0,$(SYN_BUILD)/$*/flow,synth) > $(SYN_BUILD)/$*/synth.log 2>&1 \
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
  SYN_SDC=syn/constraints.sdc FLOW_HOME=$(FLOW_HOME) \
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

# dl_core_frontend and dl_core_alu are parts of dl_core: laid out once, inside it.
PNR_UNITS ?= $(filter-out dl_core_frontend dl_core_alu,$(SYN_UNITS))

pnr:
	@[ -n "$(strip $(PNR_UNITS))" ] || { echo "pnr: no unit in PNR_UNITS"; exit 1; }
	@for u in $(PNR_UNITS); do \
	  echo "pnr $$u: log $(PNR_BUILD)/$$u/pnr.log"; mkdir -p $(PNR_BUILD)/$$u; \
	  $(MAKE) --no-print-directory pnr-$$u > $(PNR_BUILD)/$$u/pnr.log 2>&1 \
	    || { echo "pnr $$u: FAIL"; exit 1; }; \
	done; echo "pnr: $(words $(PNR_UNITS)) unit tops done"

# After the flow's last step: the flow's metrics of the routed design (worst setup and hold
# slack over the WC and BC corners, detailed-route DRC violations); a missing metric fails.
PNR_METRICS = $(PNR_BUILD)/$1/logs/asap7/$1/base
pnr-%: FORCE
	$(call syn_flow,$*,1,$(PNR_BUILD)/$*,finish)
	@python3 -c 'import json,sys; \
	  m = {}; [m.update(json.load(open(f))) for f in sys.argv[2:]]; \
	  need = ["finish__timing__setup__ws", "finish__timing__hold__ws", \
	          "detailedroute__route__drc_errors"]; \
	  miss = [k for k in need if k not in m]; \
	  miss and sys.exit("pnr %s: FAIL: metrics missing: %s" % (sys.argv[1], miss)); \
	  ok = m[need[0]] >= 0 and m[need[1]] >= 0 and m[need[2]] == 0; \
	  print("pnr %s: setup WS %s, hold WS %s, DRC violations %s %s" % (sys.argv[1], \
	        m[need[0]], m[need[1]], m[need[2]], "OK" if ok else "FAIL")); \
	  sys.exit(0 if ok else 1)' $* $(call PNR_METRICS,$*)/5_2_route.json \
	  $(call PNR_METRICS,$*)/6_report.json
