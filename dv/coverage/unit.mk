# Coverage sign-off (`make coverage`): every test of `make test`, built again with Verilator's
# line and branch coverage in $(COV_BUILD), its data merged and reported against the
# requirements' thresholds (doc/test_plan.rst, Coverage):
#   1. `make test` with BUILD=$(COV_BUILD), VFLAGS plus COV_VFLAGS and VRUNFLAGS plus
#      COV_RUNFLAGS: every run of a Verilator model writes its own data file
#      $(COV_DAT)/test_<test>.<unique>.dat; the top-level bench names its own file in its run
#      folder (dv/top/unit.mk), which takes precedence (the last plusarg counts);
#   2. every test's data files merged by verilator_coverage into $(COV_BUILD)/coverage.dat;
#   3. dv/coverage/cov_report.py: the fraction of line and branch points of rtl/ hit, per unit
#      and in total, after the exclusions of dv/coverage/exclusions, and every bin of the
#      benches' covergroups, against 90 % lines, 90 % branches and every bin; the summary table
#      on stdout, the full report in $(COV_BUILD)/coverage_report.txt.
# The target fails when a test fails (as `make test` counts it: XFAIL tests named in
# doc/known_issues.rst are expected to fail), when a test that runs a model leaves no data, when
# an exclusion has no reason or matches nothing, or when a figure misses its threshold and
# doc/known_issues.rst, Sign-off steps not run, does not name the miss (coverage_lines,
# coverage_branches, coverage_cover_points), as XFAIL does for tests.
# COV_TESTS=<tests> runs a subset for development: the figures are printed, the target fails.
# `make coverage-report` merges and reports the data of the last run again.
COV_BUILD   ?= $(BUILD)/cov
COV_DAT     ?= $(abspath $(COV_BUILD))/dat
COV_VFLAGS  := --coverage-line --coverage-user -Wno-UNOPTFLAT
COV_PYTHON  ?= python3
COV_TOOL    ?= verilator_coverage
# Tests that leave no coverage data: sw_build runs no Verilator model; core_compare_negative
# runs only models that must fail, and a failing run writes no data. A test of XFAIL that fails
# writes none either.
COV_NO_SIM  := sw_build core_compare_negative

# Each run of a Verilator model (each use of VRUNFLAGS) writes its own data file: every test
# runs in a make of its own (test_<name>), whose goal names the file, and mktemp makes it unique
# for a test that runs several models. VRUNFLAGS is given on the command line of the inner make
# (so that it holds in every unit.mk, whatever their order), as a recursive variable whose
# $(MAKECMDGOALS) each make expands; the shell's backquotes run mktemp (some unit.mk files
# expand VRUNFLAGS into their rules through $(eval), and make would expand a $(...) again).
COV_RUNFLAGS = +verilator+coverage+file+`mktemp -p $(COV_DAT) --suffix=.dat \
               $$(firstword $$(MAKECMDGOALS)).XXXXXX`

.PHONY: coverage
coverage: FORCE
	@[ "$(abspath $(COV_BUILD))" != "$(abspath $(BUILD))" ] || { \
	  echo "FAIL coverage: COV_BUILD must differ from BUILD"; exit 1; }
	@rm -rf $(COV_DAT) $(COV_BUILD)/top/run $(COV_BUILD)/coverage.dat \
	  $(COV_BUILD)/coverage_report.txt && mkdir -p $(COV_DAT)
	@echo "coverage: make test in $(COV_BUILD) with $(COV_VFLAGS), JOBS=$(JOBS)"
	@echo '$(or $(COV_TESTS),$(TESTS))' > $(COV_BUILD)/tests.list
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory test BUILD=$(COV_BUILD) JOBS=$(JOBS) \
	  VFLAGS='$(VFLAGS) $(COV_VFLAGS)' VRUNFLAGS='$(VRUNFLAGS) $(COV_RUNFLAGS)' \
	  $(if $(COV_TESTS),TESTS='$(COV_TESTS)') \
	  > $(COV_BUILD)/test.log 2>&1; \
	echo $$? > $(COV_BUILD)/test.rc; \
	echo $$(( $$(date +%s) - start )) > $(COV_BUILD)/test.time; \
	grep -E '^(FAIL|XFAIL|XPASS|Expected|No test|[0-9]+ passed)' $(COV_BUILD)/test.log; \
	echo "coverage: tests took $$(cat $(COV_BUILD)/test.time) s (log $(COV_BUILD)/test.log)"
	@$(MAKE) --no-print-directory coverage-report

# The merge and the report alone, from the data of the last `make coverage` (for instance after
# a change of dv/coverage/exclusions).
.PHONY: coverage-report
coverage-report: FORCE
	@[ -s $(COV_BUILD)/test.rc ] && [ -s $(COV_BUILD)/tests.list ] || { \
	  echo "FAIL coverage: no run of make coverage in $(COV_BUILD)"; exit 1; }
	@start=$$(date +%s); \
	find $(COV_DAT) $(COV_BUILD)/top/run -name '*.dat' -size +0 2>/dev/null | sort \
	  > $(COV_BUILD)/dat.list; \
	[ -s $(COV_BUILD)/dat.list ] || { echo "FAIL coverage: no coverage data written"; exit 1; }; \
	$(COV_TOOL) --write $(COV_BUILD)/coverage.dat $$(cat $(COV_BUILD)/dat.list) \
	  || { echo "FAIL coverage: $(COV_TOOL) could not merge the data"; exit 1; }; \
	echo "coverage: merged $$(wc -l < $(COV_BUILD)/dat.list) data files in \
	$$(( $$(date +%s) - start )) s"
	@$(COV_PYTHON) dv/coverage/cov_report.py --data $(COV_BUILD)/coverage.dat \
	  --data-list $(COV_BUILD)/dat.list --exclusions dv/coverage/exclusions \
	  --known-issues doc/known_issues.rst --tests $(COV_BUILD)/tests.list --all-tests '$(TESTS)' \
	  --no-sim '$(COV_NO_SIM)' --xfail '$(XFAIL)' --test-rc $(COV_BUILD)/test.rc \
	  --logs $(COV_BUILD)/logs --test-time $(COV_BUILD)/test.time \
	  --report $(COV_BUILD)/coverage_report.txt
