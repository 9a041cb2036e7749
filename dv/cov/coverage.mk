# Line, branch and cover-point coverage of the top-level cases and the unit testbenches. Included
# after the unit and top-level makefiles, whose file lists and flags it reuses.

COV_BUILD := $(BUILD)/cov
COV_SEED ?= $(SEED)
COV_JOBS ?= $(JOBS)
COV_MAX_CYCLES ?= $(TOP_MAX_CYCLES)
VERILATOR_COVERAGE ?= verilator_coverage

# The counters make the generated functions too large for the default optimization level, where
# one file took over fifteen minutes, so functions are split and compiled at -O1. No mutant reuses
# these objects, so the generated files are compiled in JOBS groups, which costs less in all than
# compiling each one on its own.
COV_FLAGS := --coverage-line --coverage-user --output-split-cfuncs 2000 -MAKEFLAGS OPT_FAST=-O1 \
  --output-groups $(JOBS)

COV_TOP := $(TB_COVER_BINARY)
COV_ARITH := $(COV_BUILD)/arith/czf_arith_tb
COV_GIVENS := $(COV_BUILD)/givens/czf_givens_tb
COV_GJ := $(COV_BUILD)/gj/czf_gj_tb
COV_WPROD := $(COV_BUILD)/wprod/czf_wprod_tb
COV_SEL := $(COV_BUILD)/sel/czf_sel_tb
COV_VECTORS := $(COV_BUILD)/vectors/arith/fadd.txt $(COV_BUILD)/vectors/givens/givens.txt \
  $(COV_BUILD)/vectors/gj/gj.txt $(COV_BUILD)/vectors/wprod/wprod.txt \
  $(COV_BUILD)/vectors/sel/sel.txt

.PHONY: coverage

# With the seed and the watchdog of test-top the data of the top-level cases is that of its runs,
# which run in the same build. Otherwise the cases are generated and run here.
COV_CASES_FROM := $(if $(filter $(TOP_SEED),$(COV_SEED)),$(if $(filter $(TOP_MAX_CYCLES), \
  $(COV_MAX_CYCLES)),$(TB_CASES)))

coverage: $(COV_TOP) $(COV_ARITH) $(COV_GIVENS) $(COV_GJ) $(COV_WPROD) $(COV_SEL) $(COV_VECTORS) \
  $(if $(COV_CASES_FROM),$(TB_TOP_RUNS)) | $(LOGS)
	sh dv/cov/run_coverage.sh $(COV_BUILD) $(COV_SEED) $(COV_MAX_CYCLES) $(COV_JOBS) \
	  $(VERILATOR_COVERAGE) $(COV_CASES_FROM) 2>&1 | tee $(LOGS)/coverage.log

# BUILDS
$(COV_TOP): $(TB_LISTS) $(TB_FILES) $(TB_RTL_LISTS) $(TB_RTL_SOURCES)
	mkdir -p $(@D)
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(COV_FLAGS) $(addprefix -f ,$(TB_RTL_LISTS)) \
	  $(addprefix -f ,$(TB_LISTS)) -Mdir $(@D) -o $(@F) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_ARITH): $(ARITH_TB_FILES)
	mkdir -p $(@D)
	$(VERILATOR) $(ARITH_VERILATOR_FLAGS) $(COV_FLAGS) $(ARITH_TB_FILES) --top-module czf_arith_tb \
	  -Mdir $(@D) -o $(@F) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_GIVENS): $(GIVENS_SOURCES)
	mkdir -p $(@D)
	$(VERILATOR) $(GIVENS_VERILATOR_FLAGS) $(COV_FLAGS) -f $(GIVENS_TB_F) --top-module czf_givens_tb \
	  -Mdir $(@D) -o $(@F) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_GJ): $(GJ_TB_FILES)
	mkdir -p $(@D)
	$(VERILATOR) $(GJ_VERILATOR_FLAGS) $(COV_FLAGS) $(GJ_TB_FILES) --top-module czf_gj_tb \
	  -Mdir $(@D) -o $(@F) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_WPROD): $(WPROD_TB_FILES)
	mkdir -p $(@D)
	$(VERILATOR) $(WPROD_VERILATOR_FLAGS) $(COV_FLAGS) $(WPROD_TB_FILES) --top-module czf_wprod_tb \
	  -Mdir $(@D) -o $(@F) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_SEL): $(SEL_TB_FILES) $(RTL_F) $(CHECK_F)
	mkdir -p $(@D)
	$(VERILATOR) $(SEL_VERILATOR_FLAGS) $(COV_FLAGS) $(SEL_TB_FILES) --top-module czf_sel_tb \
	  -Mdir $(@D) -o $(@F) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# UNIT VECTORS
# With the seed of a unit test the vectors are copies of its own, else they are generated anew.
ifeq ($(COV_SEED),$(ARITH_SEED))
$(COV_BUILD)/vectors/arith/fadd.txt: $(ARITH_VECTORS)/fadd.txt
	mkdir -p $(@D) && cp $(<D)/* $(@D)/
else
$(COV_BUILD)/vectors/arith/fadd.txt: dv/model/gen_arith_vectors.py dv/model/czf_float.py
	$(PYTHON) dv/model/gen_arith_vectors.py --out $(@D) --seed $(COV_SEED) --count $(ARITH_COUNT)
endif

ifeq ($(COV_SEED),$(GIVENS_SEED))
$(COV_BUILD)/vectors/givens/givens.txt: $(GIVENS_VECTORS)/givens.txt
	mkdir -p $(@D) && cp $(<D)/* $(@D)/
else
$(COV_BUILD)/vectors/givens/givens.txt: $(GIVENS_MODEL)
	$(PYTHON) dv/model/gen_unit_vectors.py --unit givens --out $(@D) --seed $(COV_SEED) \
	  --count $(GIVENS_COUNT)
endif

ifeq ($(COV_SEED),$(GJ_SEED))
$(COV_BUILD)/vectors/gj/gj.txt: $(GJ_VECTORS)/gj.txt
	mkdir -p $(@D) && cp $(<D)/* $(@D)/
else
$(COV_BUILD)/vectors/gj/gj.txt: $(GJ_MODEL)
	$(PYTHON) dv/model/gen_unit_vectors.py --unit gj --out $(@D) --seed $(COV_SEED) --count $(GJ_COUNT)
endif

ifeq ($(COV_SEED),$(WPROD_SEED))
$(COV_BUILD)/vectors/wprod/wprod.txt: $(WPROD_VECTORS)/wprod.txt
	mkdir -p $(@D) && cp $(<D)/* $(@D)/
else
$(COV_BUILD)/vectors/wprod/wprod.txt: $(WPROD_MODEL)
	$(PYTHON) dv/model/gen_unit_vectors.py --unit wprod --out $(@D) --seed $(COV_SEED) \
	  --count $(WPROD_COUNT)
endif

ifeq ($(COV_SEED),$(SEL_SEED))
$(COV_BUILD)/vectors/sel/sel.txt: $(SEL_VECTORS)/sel.txt
	mkdir -p $(@D) && cp $(<D)/* $(@D)/
else
$(COV_BUILD)/vectors/sel/sel.txt: $(SEL_MODEL)
	$(PYTHON) dv/model/gen_sel_vectors.py --out $(@D) --seed $(COV_SEED) --count $(SEL_COUNT)
endif
