# Dunlin-CC build: `make lint test elab coverage formal mutants` is the check that CI runs
# (.ci/run). `make help` lists the targets.
#
# Variables (exported, so that dv/<unit>/unit.mk recipes and sub-makes see them):
#   BUILD      build folder (build); a unit builds in $(BUILD)/<unit>/, test logs go to
#              $(BUILD)/logs/<test>.log
#   JOBS       jobs run in parallel by `make test` (default: the -j given to make, else nproc)
#   VERILATOR  the Verilator executable
#   VFLAGS     Verilator flags for test builds: assertions on, random initial state, timing,
#              default time unit 1 ns, rtl/include on the include path, two build jobs; lint
#              warnings off (lint is `make lint`), other warnings fatal; the C++ compiled without
#              optimization and in one translation unit (VCXX_SINGLE: Verilator's make files
#              otherwise compile a bench past 20,000 statements in several parts over a
#              precompiled header; the core bench took 43 s of processor time that way and 29 s
#              in one part). Most unit benches run for seconds and compile for tens of seconds;
#              `VCXX_SINGLE=` on the command line restores the parts (a ccache user such as the
#              mutant runs then recompiles only the parts that changed)
#   VOPT_FAST  Verilator flags, after VFLAGS, of a bench whose run time matters (C++ models, long
#              runs): the code that runs every cycle, the C++ models and Verilator's run-time
#              library at -O2, the code that runs once (construction, initial values) at -O0,
#              in parts. Measured per bench as build plus the runs of its tests: the core bench
#              (dv/core/unit.mk) and flow-offload's slave-port bench (dv/slave/unit.mk) gain,
#              the other unit benches do not; the top-level benches use -O1 (TOP_VOPT_<P> in
#              dv/top/unit.mk)
#   OBJCACHE   the compiler cache in front of Verilator's C++ compiles: ccache when on PATH,
#              with its cache in $(BUILD)/ccache (CCACHE_DIR), so that the run-time library
#              that every bench compiles (20 s of processor time at -O0, 31 s at -O2) compiles
#              once per set of flags
#   VRUNFLAGS  run-time flags of a Verilator model: random reset values, fixed seed (SEED)
#   COVERAGE   1 (default): every test bench is built with Verilator's line, branch and user
#              coverage of rtl/ and the user coverage (covergroups) of dv/ (COV_VFLAGS, added to
#              VFLAGS) and every run of a model writes its own
#              data file into $(BUILD)/cov/dat (COV_RUNFLAGS, added to VRUNFLAGS), so that the
#              tests run once, instrumented, and `make coverage` merges and reports what `make
#              test` left (dv/coverage/unit.mk); 0: plain builds (the mutant runs)
#
# A unit plugs in with dv/<unit>/unit.mk:
#   TESTS += <unit>_<name>        each test runs as `make test_<unit>_<name>`; the recipe exits 0
#                                 and prints a line `PASS` on pass, exits non-zero on failure
#   XFAIL += <unit>_<name>        a failing test that doc/known_issues.rst names (an XFAIL name
#                                 missing there counts as a failure)
#   test_<unit>_<name>: ; <recipe>
#   LINT_TOPS += <wrapper>        lint wrapper module in lint/<wrapper>.sv with a parameter
#                                 Preset, linted and elaborated by `make lint` and `make elab`
#                                 at Preset 0 (flow-offload) and 1 (board-mgmt)
#   LINT_UNIT_TOPS += <wrapper>   a unit's wrapper, for `make lint-<wrapper>.<P>` and
#                                 `elab-<wrapper>.<P>` while working on that unit (seconds, where
#                                 the cluster takes minutes); not in `make lint` or `make elab`
#   LINT_FILES_<wrapper> := <.f file lists or source files the wrapper needs>
#   LINT_FIRST += <wrapper>       linted and elaborated before the others (the largest first)
# Which wrappers are LINT_TOPS: the cluster (dl_cluster_lint) elaborates every unit with the
# parameter values it is shipped with at both presets, so a unit's wrapper that sets the same
# values repeats part of the cluster's lint and elaboration and checks nothing more. Every unit
# wrapper does: the Cfg of its Preset, the port structs of dl_pkg or DL_CLUSTER_TYPEDEFS, and
# the cluster's own values of SlotIdx (the last slot; the cluster has every slot), PagePresent
# (the nine pages with a target), WqPushPresent, NumIrqSources, FaultLogDepth and
# RetireOnResponse (the defaults or the cluster's). dl_common_lint stays in LINT_TOPS: it
# builds the common cells at parameter values that no unit sets (FIFO depths 4 and 3 with
# FallThrough 0 and 1, the two-clock cells on a second clock, the RAM wrappers as a macro, a
# flop array and a two-port array).
# For a SystemVerilog test bench run by `verilator --binary`, a recipe can be
#   $(call vl_binary_test,<build dir>,<top module>,<sources and -f lists>,<plusargs>)
# Scheduling of `make test` (run time only; what a test checks does not depend on it):
#   $(eval $(call test_bench,<name>,<lock file>,<target>,<test pattern>))
#                                 a test bench that several tests share: `make test` builds it
#                                 first, as a job of its own (bench-<name>, log in
#                                 $(BUILD)/logs/build/), under the lock its tests take, when a
#                                 test of TESTS matches the pattern (make's %)
#   TEST_FIRST += <test>|bench-<name>
#                                 jobs started before the others, longest first
#   TEST_LATE += <test>           tests started after the others, in this order (a name that
#                                 repeats keeps its first place): the tests of the bench whose
#                                 build ends last, longest first
#
# Formatting: `make format FILES="<your files>"` applies lint/.verible-format to your own files;
# `make lint` checks every .sv/.svh under rtl/ and lint/ against it.

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD     ?= build
# the -j of the command line (`make -j4 test` runs four tests at a time), nproc without one
JOBS      ?= $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),$(shell nproc))
SEED      ?= 1
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_LINT   ?= verible-verilog-lint

VCXX_SINGLE ?= -MAKEFLAGS VM_PARALLEL_BUILDS=0
VFLAGS    := --assert --x-initial unique --x-assign unique --timing --timescale 1ns/1ps \
             -Wno-lint -Wno-style -Irtl/include -j 2 \
             -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
             $(VCXX_SINGLE)
VOPT_FAST := -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS OPT_SLOW=-O0 \
             -MAKEFLAGS VM_PARALLEL_BUILDS=1
# Verilator's C++ compiles go through ccache where it is on PATH (OBJCACHE, read by Verilator's
# make files), with one cache in the build folder: every bench compiles the same run-time
# library (verilated.cpp and its companions, 20 s of processor time at -O0), which then
# compiles once per set of flags instead of once per bench.
OBJCACHE  ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR
VRUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)
# Coverage instrumentation (COVERAGE=1). -Wno-UNOPTFLAT: the coverage counters make some
# combinational signals look like loops at the variable level (a performance warning only).
# Each run of a model (each use of VRUNFLAGS) writes its own data file: every test runs in a make
# of its own (test_<name>), whose goal names the file, and mktemp makes it unique for a test
# that runs several models (the shell's backquotes run mktemp: some unit.mk files expand
# VRUNFLAGS into their rules through $(eval), and make would expand a $(...) again). The
# top-level bench names its own file in its run folder (dv/top/unit.mk), which takes precedence
# (the last plusarg counts).
COVERAGE  ?= 1
COV_DAT   := $(abspath $(BUILD))/cov/dat
# The report reads the points of rtl/ and the covergroup bins only (dv/coverage/cov_report.py),
# so the benches' own code (dv/) carries no line or branch counter: the Verilator configuration
# file COV_TB_OFF turns them off there; the covergroups of dv/ keep their bins.
COV_TB_OFF   := $(CURDIR)/dv/coverage/tb_off.vlt
COV_VFLAGS   := --coverage-line --coverage-user -Wno-UNOPTFLAT $(COV_TB_OFF)
COV_RUNFLAGS := +verilator+coverage+file+`mkdir -p $(COV_DAT) && mktemp -p $(COV_DAT) \
                --suffix=.dat $(or $(firstword $(MAKECMDGOALS)),run).XXXXXX`
ifeq ($(COVERAGE),1)
VFLAGS    += $(COV_VFLAGS)
VRUNFLAGS += $(COV_RUNFLAGS)
endif
export BUILD VERILATOR VFLAGS VOPT_FAST VRUNFLAGS COVERAGE
# Yosys's abc can hang with a long TMPDIR.
export TMPDIR := /tmp

# Build and run one Verilator --binary test bench.
vl_binary_test = mkdir -p $1 && $(VERILATOR) $(VFLAGS) --binary --quiet-stats --Mdir $1 \
                 --top-module $2 $3 -o V$2 && $1/V$2 $(VRUNFLAGS) $4

# test_bench <name>, <lock file>, <target>, <test pattern>: bench-<name> makes <target> under
# <lock file>.
define test_bench
TEST_BUILDS += bench-$1
TEST_BENCH_TESTS_bench-$1 = $4
.PHONY: bench-$1
bench-$1:
	@mkdir -p $(dir $(strip $2))
	@flock $(strip $2) $$(MAKE) --no-print-directory $(strip $3)
endef

TESTS       :=
XFAIL       :=
LINT_TOPS   :=
LINT_UNIT_TOPS :=
TEST_BUILDS :=
TEST_FIRST  :=
TEST_LATE   :=
LINT_FIRST  :=
include $(wildcard dv/*/unit.mk)
# Synthesis and layout targets (synth, pnr), outside the per-landing CI.
-include syn/synth.mk

PRESETS   := 0 1
# A .f entry of LINT_FILES_<top> is passed with -f, anything else as a source file.
lint_files = $(foreach f,$(LINT_FILES_$1),$(if $(filter %.f,$f),-f $f,$f)) lint/$1.sv

.PHONY: help list test lint elab format clean lint-format lint-verible FORCE

help:
	@echo "make lint   Verilator -Wall and slang per LINT_TOPS entry and Preset; Verible format"
	@echo "            check and style lint"
	@echo "make test   every test in TESTS, JOBS=$(JOBS) in parallel, logs in $(BUILD)/logs/;"
	@echo "            benches built with coverage (COVERAGE=$(COVERAGE))"
	@echo "make coverage  merge and report the coverage data of the last make test"
	@echo "make elab   Yosys elaboration per LINT_TOPS entry and Preset: no latch, loop, undriven"
	@echo "            or multiply driven net (syn/elab.tcl)"
	@echo "make test_<name>       one test ($(words $(TESTS)) in TESTS; make list shows them)"
	@echo "make lint-<top>.<P>    one lint wrapper at one Preset; elab-<top>.<P> likewise"
	@echo "make format FILES=...  apply lint/.verible-format to the given files"
	@echo "make clean             remove $(BUILD)/"
	@echo "Variables: BUILD=$(BUILD) JOBS=$(JOBS) SEED=$(SEED)"

list:
	@echo "TESTS:"; for t in $(TESTS); do echo "  $$t"; done
	@echo "XFAIL:"; for t in $(XFAIL); do echo "  $$t"; done
	@echo "LINT_TOPS:"; for t in $(LINT_TOPS); do echo "  $$t"; done
	@echo "LINT_UNIT_TOPS:"; for t in $(LINT_UNIT_TOPS); do echo "  $$t"; done

# ---------------------------------------------------------------------------------------------
# test: each test's output goes to $(BUILD)/logs/<name>.log, its exit code to <name>.rc, its wall
# time in seconds to <name>.time and its processor time to <name>.cpu (bash's `times`: the
# second line is user and system time of every process the test ran). A test passes when it
# exits 0 and its log holds a line starting with PASS.
# Order of the jobs: those named in TEST_FIRST (tests and bench-<name> builds) in that order,
# then the other bench builds, then the other tests in TESTS order, then those of TEST_LATE in
# that order (make starts jobs in the order of its goals). A bench build that fails
# fails no test by itself: each test of that bench builds it again in its own log, and fails
# there.
# ---------------------------------------------------------------------------------------------

uniq        = $(if $1,$(firstword $1) $(call uniq,$(filter-out $(firstword $1),$1)))
TEST_JOBS   = $(addprefix testbuild-,$(foreach b,$(TEST_BUILDS), \
                $(if $(filter $(TEST_BENCH_TESTS_$b),$(TESTS)),$b))) $(addprefix testrun-,$(TESTS))
TEST_EARLY  = $(foreach t,$(TEST_FIRST),$(filter testbuild-$t testrun-$t,$(TEST_JOBS)))
TEST_LATER  = $(filter $(TEST_JOBS),$(addprefix testrun-,$(call uniq,$(TEST_LATE))))
TEST_ORDER  = $(TEST_EARLY) $(filter-out $(TEST_EARLY) $(TEST_LATER),$(TEST_JOBS)) \
              $(filter-out $(TEST_EARLY),$(TEST_LATER))

test:
	@rm -rf $(BUILD)/logs $(COV_DAT) && mkdir -p $(BUILD)/logs/build
	@echo '$(TESTS)' > $(BUILD)/logs/tests.list; echo '$(COVERAGE)' > $(BUILD)/logs/coverage
	@start=$$(date +%s); \
	$(if $(strip $(TESTS)),$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_ORDER) || true;) \
	echo $$(( $$(date +%s) - start )) > $(BUILD)/logs/test.time
	@pass=0; fail=0; xfailed=""; \
	for t in $(TESTS); do \
	  log=$(BUILD)/logs/$$t.log; \
	  ok=0; [ "$$(cat $(BUILD)/logs/$$t.rc 2>/dev/null)" = 0 ] && grep -q '^PASS' $$log && ok=1; \
	  xf=0; case " $(XFAIL) " in *" $$t "*) xf=1;; esac; \
	  if [ $$xf = 1 ] && ! grep -qw -- "$$t" doc/known_issues.rst 2>/dev/null; then \
	    echo "FAIL  $$t (in XFAIL but not in doc/known_issues.rst)"; fail=$$((fail+1)); \
	  elif [ $$ok = 1 ] && [ $$xf = 1 ]; then \
	    echo "XPASS $$t (remove from XFAIL)"; pass=$$((pass+1)); \
	  elif [ $$ok = 1 ]; then \
	    echo "PASS  $$t ($$(cat $(BUILD)/logs/$$t.time) s)"; pass=$$((pass+1)); \
	  elif [ $$xf = 1 ]; then \
	    echo "XFAIL $$t"; xfailed="$$xfailed $$t"; \
	  else \
	    echo "FAIL  $$t (see $$log)"; fail=$$((fail+1)); \
	  fi; \
	done; \
	[ -n "$$xfailed" ] && echo "Expected failures (doc/known_issues.rst):$$xfailed"; \
	cat $(BUILD)/logs/*.cpu $(BUILD)/logs/build/*.cpu 2>/dev/null | awk 'FNR % 2 == 0 { \
	  for (i = 1; i <= 2; i++) { split($$i, t, /[ms]/); cpu += 60 * t[1] + t[2] } } \
	  END { printf "make test: %d s wall, %d s processor time (tests and bench builds)\n", \
	  '"$$(cat $(BUILD)/logs/test.time)"', cpu }'; \
	[ -z "$(strip $(TESTS))" ] && echo "No test in TESTS: a run without tests fails"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail = 0 ] && [ -n "$(strip $(TESTS))" ]; rc=$$?; echo $$rc > $(BUILD)/logs/test.rc; \
	exit $$rc

testrun-%: FORCE
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory test_$* > $(BUILD)/logs/$*.log 2>&1; \
	echo $$? > $(BUILD)/logs/$*.rc; \
	echo $$(( $$(date +%s) - start )) > $(BUILD)/logs/$*.time; \
	times > $(BUILD)/logs/$*.cpu

testbuild-%: FORCE
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $* > $(BUILD)/logs/build/$*.log 2>&1 \
	  || echo "build $* failed (see $(BUILD)/logs/build/$*.log); its tests build it again"; \
	echo $$(( $$(date +%s) - start )) > $(BUILD)/logs/build/$*.time; \
	times > $(BUILD)/logs/build/$*.cpu

# ---------------------------------------------------------------------------------------------
# lint: lint-<top>.<preset> runs Verilator -Wall (waivers in lint/verilator.vlt) and slang with
# -Wextra as errors. Not enabled in slang: its unused-* warnings (Verilator's UNUSED checks
# cover them, and slang cannot see the Verilator waivers) and useless-cast (a width cast in
# parameterized code is a no-op at some parameter values and needed at others).
# ---------------------------------------------------------------------------------------------

SLANG_FLAGS := -q -Wextra -Wno-useless-cast -Werror

# LINT_TOPS in the order of the jobs: the largest (LINT_FIRST) first, so that `make -j` does not end
# with one of them alone.
LINT_ORDER = $(filter $(LINT_FIRST),$(LINT_TOPS)) $(filter-out $(LINT_FIRST),$(LINT_TOPS))

lint: $(foreach t,$(LINT_ORDER),$(foreach p,$(PRESETS),lint-$t.$p)) lint-format lint-verible
	@[ -n "$(strip $(LINT_TOPS))" ] || { echo "No lint top in LINT_TOPS"; exit 1; }
	@echo "lint: $(words $(LINT_TOPS)) tops x Presets $(PRESETS) clean, format and style clean"

lint-%: FORCE
	@echo "lint $(basename $*) Preset=$(subst .,,$(suffix $*))"
	@$(VERILATOR) --lint-only -Wall --quiet-stats lint/verilator.vlt -Irtl/include \
	  $(call lint_files,$(basename $*)) --top-module $(basename $*) \
	  -GPreset=$(subst .,,$(suffix $*))
	@$(SLANG) $(SLANG_FLAGS) -Irtl/include $(call lint_files,$(basename $*)) \
	  --top $(basename $*) -GPreset=$(subst .,,$(suffix $*))

# Verible's format check covers rtl/ and lint/. The test benches under dv/ are left out: on class
# code the formatter wraps format strings and aligns unpacked dimensions into hard-to-read
# shapes. Verible's style lint covers all three folders.
FORMAT_FILES = $(sort $(shell find rtl lint -name '*.sv' -o -name '*.svh' 2>/dev/null))
STYLE_FILES  = $(sort $(shell find rtl lint dv -name '*.sv' -o -name '*.svh' 2>/dev/null))
lint-format:
	@bad=0; for f in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile lint/.verible-format $$f | diff -u $$f - > /dev/null \
	    || { echo "format: $$f (make format FILES=$$f)"; bad=1; }; \
	done; [ $$bad = 0 ]

lint-verible:
	@$(VERIBLE_LINT) --rules_config lint/.verible-lint $(STYLE_FILES)

format:
	@[ -n "$(FILES)" ] || { echo "usage: make format FILES=<files>"; exit 1; }
	$(VERIBLE_FORMAT) --flagfile lint/.verible-format --inplace $(FILES)

# ---------------------------------------------------------------------------------------------
# elab: Yosys with read_slang, then syn/elab.tcl's checks; log in $(BUILD)/elab/<top>.<P>.log
# ---------------------------------------------------------------------------------------------

elab: $(foreach t,$(LINT_ORDER),$(foreach p,$(PRESETS),elab-$t.$p))
	@[ -n "$(strip $(LINT_TOPS))" ] || { echo "No top in LINT_TOPS"; exit 1; }
	@echo "elab: $(words $(LINT_TOPS)) tops x Presets $(PRESETS) clean"

elab-%: FORCE
	@mkdir -p $(BUILD)/elab
	@ELAB_TOP=$(basename $*) ELAB_PRESET=$(subst .,,$(suffix $*)) \
	  ELAB_FILES="-Irtl/include $(call lint_files,$(basename $*))" \
	  $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl \
	  || { grep -E '^(elab |ERROR)' $(BUILD)/elab/$*.log; \
	       echo "elab $*: FAIL (see $(BUILD)/elab/$*.log)"; exit 1; }
	@grep '^elab ' $(BUILD)/elab/$*.log

clean:
	rm -rf $(BUILD)

FORCE:
