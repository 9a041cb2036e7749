# Mutation runs against the table in dv/mutants/mutants.tsv.

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_OUT ?= $(BUILD)/mutants
# Mutants built and run at once, each in a job slot of a parallel make above it, and wall-clock
# limits that grow as the cores shrink, so that a two-core machine does not cut a slow build
# short. A limit reached is reported as such.
MUTANT_JOBS ?= $(JOBS)
MUTANT_BUILD_TIMEOUT ?= $(shell n=$(JOBS); t=$$(( 9600 / n )); echo $$(( t > 1200 ? t : 1200 )))
MUTANT_TEST_TIMEOUT ?= $(shell n=$(JOBS); t=$$(( 4800 / n )); echo $$(( t > 600 ? t : 600 )))
MUTANT_PROOF_TIMEOUT ?= $(shell n=$(JOBS); t=$$(( 7200 / n )); echo $$(( t > 900 ? t : 900 )))
MUTANT_UNITS ?=
MUTANT_IDS ?=

MUTANT_ARGS = --table $(MUTANT_TABLE) --out $(MUTANT_OUT) --jobs $(MUTANT_JOBS) \
  --make-jobs $(JOBS) --seed $(SEED) --verilator "$(VERILATOR)" \
  --build-timeout $(MUTANT_BUILD_TIMEOUT) --test-timeout $(MUTANT_TEST_TIMEOUT) \
  --proof-timeout $(MUTANT_PROOF_TIMEOUT) $(MUTANT_INPUTS) \
  $(if $(strip $(MUTANT_UNITS)),--units $(MUTANT_UNITS)) \
  $(if $(strip $(MUTANT_IDS)),--ids $(MUTANT_IDS))

.PHONY: mutants mutants-survey test-mutants

# The unmutated copy takes the cases and unit vectors of the repository's own build, when they
# come from the same seed, and its unit testbenches come from the compiler cache once those of the
# repository are built. Its top-level testbench is built with flags of its own (see run.py), so
# the run does not wait for the repository's one.
MUTANT_INPUTS = $(if $(filter $(SEED),$(TOP_SEED)),--cases $(TB_CASES)) --inputs $(BUILD)

# MUTANT_UNITS limits the run to the units whose own tests pass so far.
mutants: $(UNIT_BENCHES) $(if $(filter $(SEED),$(TOP_SEED)),$(TB_CASE_LIST)) | $(LOGS)
	$(PYTHON) dv/mutants/run.py $(MUTANT_ARGS) 2>&1 | tee $(LOGS)/mutants.log

# Coverage of every top-level case on the unmutated RTL, read by draw.py --survey.
mutants-survey: | $(LOGS)
	$(PYTHON) dv/mutants/run.py --survey $(MUTANT_ARGS) 2>&1 | tee $(LOGS)/mutants_survey.log

# The runner's job slots against a job server of its own, a few seconds, so make test runs them.
test: test-mutants

test-mutants: | $(LOGS)
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/mutants/test_slots.py 2>&1 | tee $(LOGS)/test_mutants.log
