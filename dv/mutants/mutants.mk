# MUTATION TESTS
# The mutants of a unit join MUTANT_CI_UNITS once its own tests pass.
MUTANT_UNITS    ?= compress bufmgr protocol
MUTANT_CI_UNITS ?= compress bufmgr protocol
MUTANT_JOBS     ?= 2

.PHONY: mutants mutants-ci mutants-draw

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --record $(MUTANT_UNITS)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) $(MUTANT_CI_UNITS)

# Adds rows for lines that are gone or no longer build, and keeps every other row.
mutants-draw:
	$(PYTHON) dv/mutants/draw.py
