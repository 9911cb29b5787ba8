# Formal proofs (SymbiYosys): `make formal` runs every task of every dv/formal/<unit>.sby, one
# at a time, in $(BUILD)/formal/<unit>_<task>/, and prints one line per task. A task passes only
# when sby reports PASS (prove: every assertion proved; cover: every cover reached) and its model
# holds at least one assertion (prove) or cover (cover) statement; failed, unknown, timed-out,
# errored or missing results fail. Not part of `make test`; CI runs it beside the tests (.ci/run).
# `make formal FORMAL_UNITS=<unit>` runs one proof file. sby's own log: $(BUILD)/formal/<unit>.log.

SBY          ?= sby
FORMAL_UNITS ?= dl_fifo_sync dl_rr_arb dl_credit_counter dl_spm_arb
FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_BUILD)
	@command -v $(SBY) > /dev/null || { echo "FAIL formal: $(SBY) not found"; exit 1; }
	@pass=0; fail=0; \
	for unit in $(FORMAL_UNITS); do \
	  sby_file=dv/formal/$$unit.sby; \
	  [ -f $$sby_file ] || { echo "FAIL  $$unit: $$sby_file missing"; fail=$$((fail+1)); \
	                         continue; }; \
	  tasks=$$(awk '/^\[tasks\]/ {f = 1; next} /^\[/ {f = 0} f && NF {print $$1}' $$sby_file); \
	  [ -n "$$tasks" ] || { echo "FAIL  $$unit: no task"; fail=$$((fail+1)); continue; }; \
	  echo "sby $$unit: $$(echo $$tasks | wc -w) tasks"; \
	  $(SBY) -f --sequential --prefix $(FORMAL_BUILD)/$$unit $$sby_file \
	    > $(FORMAL_BUILD)/$$unit.log 2>&1; \
	  for task in $$tasks; do \
	    dir=$(FORMAL_BUILD)/$${unit}_$$task; \
	    status=$$(awk '{print $$1; exit}' $$dir/status 2>/dev/null); \
	    status=$${status:-MISSING}; \
	    secs=$$(sed -n 's/.*Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* (\([0-9]*\)).*/\1/p' \
	            $$dir/logfile.txt 2>/dev/null | tail -1); \
	    asserts=$$(grep -c 'FLAVOR "assert"' $$dir/model/design.il 2>/dev/null); \
	    covers=$$(grep -c 'FLAVOR "cover"' $$dir/model/design.il 2>/dev/null); \
	    case $$task in \
	      *_cover) count=$${covers:-0}; kind=covers;; \
	      *) count=$${asserts:-0}; kind=assertions;; \
	    esac; \
	    line="$$unit $$task ($${secs:-?} s, $$count $$kind)"; \
	    if [ "$$status" = PASS ] && [ "$$count" -gt 0 ]; then \
	      echo "PASS  $$line"; pass=$$((pass+1)); \
	    else \
	      echo "FAIL  $$line: $$status (see $$dir/logfile.txt)"; fail=$$((fail+1)); \
	    fi; \
	  done; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$fail = 0 ] && [ $$pass -gt 0 ]
