# OpenROAD flow configuration of one Dunlin-CC unit top, for ASAP7. One file serves every unit and
# both presets; syn/synth.mk sets the variables below and calls the flow:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk <step>
# The top is the unit's lint wrapper lint/<unit>_lint.sv (every port of the unit on a wrapper
# port, configuration chosen by its Preset parameter), so one file list and one SDC cover both
# presets. Variables from syn/synth.mk:
#   DL_UNIT         unit module, e.g. dl_spm (top dl_spm_lint)
#   DL_PRESET       0 flow-offload (make synth), 1 board-mgmt (make pnr)
#   DL_SOURCES      the unit's sources: .f lists (expanded here) and .sv files, relative to the
#                   repository; the simulation models of the memory macros are dropped, since
#                   synthesis uses the macros' Liberty and LEF views
#   DL_ABC_PERIOD   clock period in ps that abc maps for: the unit's fastest clock
#   DL_CORE_UTIL    core utilization in percent for the floorplan (layout only)
#   WORK_HOME       build folder of the run (build/syn/<unit> or build/pnr/<unit>)

DL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

ifeq ($(strip $(DL_UNIT)),)
  $(error syn/config.mk: DL_UNIT is not set; run it through make synth-<unit> or make pnr)
endif
ifeq ($(strip $(DL_SOURCES)),)
  $(error syn/config.mk: DL_SOURCES is not set for $(DL_UNIT))
endif

export PLATFORM         = asap7
export DESIGN_NAME      = $(DL_UNIT)_lint
export DESIGN_NICKNAME  = $(DL_UNIT)

# File lists: every word of a .f list is a source, a nested list after -f, or an option (+incdir,
# taken from VERILOG_INCLUDE_DIRS instead). First occurrences are kept, in order.
dl_f_words  = $(if $1,$(shell sed -e 's://.*::' -e 's:#.*::' $(DL_ROOT)/$1))
dl_expand   = $(foreach w,$1,$(if $(filter %.f,$w),$(call dl_expand,$(call dl_f_words,$w)),\
                $(if $(filter -% +%,$w),,$w)))
dl_uniq     = $(if $1,$(firstword $1) $(call dl_uniq,$(filter-out $(firstword $1),$1)))
DL_RTL     := $(call dl_uniq,$(filter-out rtl/common/tech/%,$(call dl_expand,$(DL_SOURCES))))

export VERILOG_FILES        = $(addprefix $(DL_ROOT)/,$(DL_RTL))
export VERILOG_INCLUDE_DIRS = $(DL_ROOT)/rtl/include
# DL_ASAP7 selects the ASAP7 clock-gating cell in dl_clock_gate; the flow defines SYNTHESIS,
# which leaves out the assertions.
export VERILOG_DEFINES      = -D DL_ASAP7
export VERILOG_TOP_PARAMS   = Preset $(DL_PRESET)
export SDC_FILE             = $(DL_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND   = slang
# Yosys's coarse synthesis without its generic abc pass; the flow maps with abc against the
# Liberty files afterwards, and the adders go through the flow's Kogge-Stone map (ADDER_MAP_FILE
# empty: the ASAP7 full-adder cells make slow ripple adders).
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =
export ABC_CLOCK_PERIOD_IN_PS = $(DL_ABC_PERIOD)

# The cluster top keeps the hierarchy of its large modules: yosys maps each distinct module
# once (the six cores share one module, so they cost one core's mapping) and flattens the small
# ones into their parents. A flat run of the whole cluster did not finish abc's mapping on this
# machine. The timing run reads the whole hierarchical netlist, so every path across a kept
# boundary is timed as one path.
ifeq ($(DL_UNIT),dl_cluster)
  export SYNTH_HIERARCHICAL     = 1
  export SYNTH_MINIMUM_KEEP_SIZE = 20000
endif

# Slow corner for synthesis and setup, fast corner for hold.
export CORNER               = WC
export CORNERS              = WC BC

# Memory macros: every fakeram (one port) and fakeregfile (1R1W) geometry that the RAM wrappers
# can pick (rtl/common/dl_ram_pkg.sv). The platform has one Liberty view per macro; the flow
# reads it at both corners.
DL_MACROS := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
             fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
             fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
             fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS      = $(foreach m,$(DL_MACROS),$(PLATFORM_DIR)/lef/$m.lef)
export ADDITIONAL_LIBS      = $(foreach m,$(DL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$m.lib)
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout (make pnr): a 2 um halo around each macro, as the RAM wrapper's footprint rule assumes.
export MACRO_PLACE_HALO     = 2 2
export CORE_UTILIZATION     = $(if $(DL_CORE_UTIL),$(DL_CORE_UTIL),40)
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.60
# No buffers on the ports: a unit's ports are internal boundaries that the cluster joins to its
# neighbours' gates, not pins; the SDC's driving cell and load stand for those neighbours, and a
# port buffer would add two gate delays to a path whose budget is set between neighbours (the
# scratchpad grant loop's, for one).
export DONT_BUFFER_PORTS    = 1
# Hold repair (after clock-tree synthesis and after global route) to 10 ps of slack, not 0: it
# works on estimated parasitics, and the detailed route changes them by a few ps. With a margin
# of 0 the cluster control's layout ended at -1.0 ps at WC (the removal check of rst_ni at a
# flop whose clock arrives 9.5 ps after the port delays' reference flop).
export HOLD_SLACK_MARGIN    = 10
# Per-corner slack and unrouted nets of the routed design for make pnr's check.
export POST_FINAL_REPORT_TCL = $(DL_ROOT)/syn/pnr_report.tcl
