# Mutation sign-off (dv/mutants): `make mutants` applies each one-line RTL fault of
# dv/mutants/mutants.tsv to a copy of the tree in $(BUILD)/mutants/<id>/, runs the test named
# beside it there with its own build, and fails if a mutant survives unwaived or could not run
# (dv/mutants/mutants.py, doc/test_plan.rst, Mutation testing). MUTANT_IDS="m01 m02" runs a
# subset; MUTANT_TIMEOUT is the wall-clock limit of one mutant in seconds.
MUTANTS_TABLE := dv/mutants/mutants.tsv

.PHONY: mutants mutants-check
mutants: FORCE
	MUTANT_VERILATOR="$(VERILATOR)" python3 dv/mutants/mutants.py run $(MUTANTS_TABLE) \
	  $(BUILD)/mutants $(JOBS)

# The old text of every mutant found exactly once in its file (after an edit of the RTL).
mutants-check: FORCE
	python3 dv/mutants/mutants.py check $(MUTANTS_TABLE)
