# MUTATION TESTS
# Each suite gets one shared build holding all of its rows, selected at run time
# by +mutant=<number>. The builds use -O1, at which a top-level build takes well
# under half the CPU of -O2 and the tests run as fast.
MUTANT_UNITS       ?= ingress forward bufmgr egress clock compress protocol regs
MUTANT_CI_UNITS    ?= $(MUTANT_UNITS)
MUTANT_JOBS        ?= $(or $(NPROC),2)
MUTANT_BUILD_JOBS  ?= 2
MUTANT_OPT         ?= 1
MUTANT_FLAGS        = --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
                      --build-jobs $(MUTANT_BUILD_JOBS) --opt $(MUTANT_OPT)

MUTANTS_AFTER      ?=

.PHONY: mutants mutants-ci mutants-draw

mutants:
	$(PYTHON) dv/mutants/run.py $(MUTANT_FLAGS) --record $(MUTANT_UNITS)

mutants-ci: | $(MUTANTS_AFTER)
	$(call TIMED,mutants) $(PYTHON) dv/mutants/run.py $(MUTANT_FLAGS) $(MUTANT_CI_UNITS)

# Adds rows for lines that are gone or no longer build, and keeps every other row.
mutants-draw:
	$(PYTHON) dv/mutants/draw.py
