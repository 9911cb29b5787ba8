# Coverage sign-off (`make coverage`): the merge and report of the coverage data that the last
# `make test` left (doc/test_plan.rst, Coverage). `make test` builds every bench with Verilator's
# line, branch and user coverage and every run of a model writes its own data file (Makefile,
# COVERAGE, COV_VFLAGS, COV_RUNFLAGS): the tests run once, and their verdicts and coverage come
# from that one run. This target
#   1. checks that a whole, instrumented `make test` ran to its end in $(BUILD) (its
#      $(BUILD)/logs/test.rc, tests.list and coverage files), and takes only data files written
#      since it started (older ones, of an earlier run, are stale and left out);
#   2. merges every test's data files with verilator_coverage into $(COV_BUILD)/coverage.dat;
#   3. runs dv/coverage/cov_report.py: the fraction of line and branch points of rtl/ hit, per
#      unit and in total, after the exclusions of dv/coverage/exclusions, and every bin of the
#      benches' covergroups, against 90 % lines, 90 % branches and every bin; the summary table
#      on stdout, the full report in $(COV_BUILD)/coverage_report.txt.
# It fails when make test failed (as `make test` counts it: XFAIL tests named in
# doc/known_issues.rst are expected to fail), ran a subset or uninstrumented, when a test that
# runs a model left no data of this run, when an exclusion has no reason or matches nothing, or
# when a figure misses its threshold and doc/known_issues.rst, Sign-off steps not run, does not
# name the miss (coverage_lines, coverage_branches, coverage_cover_points), as XFAIL does for
# tests.
COV_BUILD   ?= $(BUILD)/cov
COV_PYTHON  ?= python3
COV_TOOL    ?= verilator_coverage
COV_LOGS    := $(BUILD)/logs
# Tests that leave no coverage data: sw_build runs no Verilator model; core_compare_negative
# runs only models that must fail, and a failing run writes no data. A test of XFAIL that fails
# writes none either.
COV_NO_SIM  := sw_build core_compare_negative

.PHONY: coverage
coverage: FORCE
	@[ -s $(COV_LOGS)/test.rc ] && [ -s $(COV_LOGS)/tests.list ] || { \
	  echo "FAIL coverage: no finished make test in $(BUILD) (run make test first)"; exit 1; }
	@[ "$$(cat $(COV_LOGS)/coverage)" = 1 ] || { \
	  echo "FAIL coverage: the last make test in $(BUILD) ran without COVERAGE=1"; exit 1; }
	@mkdir -p $(COV_BUILD) && rm -f $(COV_BUILD)/coverage.dat $(COV_BUILD)/coverage_report.txt
	@find $(COV_DAT) $(TOP_BUILD)/run -name '*.dat' -size +0 -newer $(COV_LOGS)/tests.list \
	  2>/dev/null | sort > $(COV_BUILD)/dat.list; \
	[ -s $(COV_BUILD)/dat.list ] || { echo "FAIL coverage: no coverage data written"; exit 1; }; \
	$(COV_TOOL) --write $(COV_BUILD)/coverage.dat $$(cat $(COV_BUILD)/dat.list) \
	  || { echo "FAIL coverage: $(COV_TOOL) could not merge the data"; exit 1; }; \
	echo "coverage: merged $$(wc -l < $(COV_BUILD)/dat.list) data files of the make test run"
	@$(COV_PYTHON) dv/coverage/cov_report.py --data $(COV_BUILD)/coverage.dat \
	  --data-list $(COV_BUILD)/dat.list --exclusions dv/coverage/exclusions \
	  --known-issues doc/known_issues.rst --tests $(COV_LOGS)/tests.list --all-tests '$(TESTS)' \
	  --no-sim '$(COV_NO_SIM)' --xfail '$(XFAIL)' --test-rc $(COV_LOGS)/test.rc \
	  --report $(COV_BUILD)/coverage_report.txt
