# Mutation runs against the table in dv/mutants/mutants.tsv.

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_OUT ?= $(BUILD)/mutants
MUTANT_JOBS ?= 3
MUTANT_UNITS ?=
MUTANT_IDS ?=

MUTANT_ARGS = --table $(MUTANT_TABLE) --out $(MUTANT_OUT) --jobs $(MUTANT_JOBS) \
  --make-jobs $(JOBS) --seed $(SEED) --verilator "$(VERILATOR)" \
  $(if $(strip $(MUTANT_UNITS)),--units $(MUTANT_UNITS)) \
  $(if $(strip $(MUTANT_IDS)),--ids $(MUTANT_IDS))

.PHONY: mutants mutants-survey

# MUTANT_UNITS limits the run to the units whose own tests pass so far.
mutants: | $(LOGS)
	$(PYTHON) dv/mutants/run.py $(MUTANT_ARGS) 2>&1 | tee $(LOGS)/mutants.log

# Coverage of every top-level case on the unmutated RTL, read by draw.py --survey.
mutants-survey: | $(LOGS)
	$(PYTHON) dv/mutants/run.py --survey $(MUTANT_ARGS) 2>&1 | tee $(LOGS)/mutants_survey.log
