TB_BUILD ?= $(BUILD)/tb
TB_CASES ?= $(BUILD)/cases
TB_F := dv/tb/czf_tb.f
TB_COVER_F := $(wildcard dv/tb/czf_tb_cover.f)
TB_LISTS := $(TB_F) $(TB_COVER_F)
TB_FILES := $(shell cat $(TB_LISTS))
TB_RTL_LISTS ?= rtl/czf_top.f $(wildcard rtl/czf_check.f rtl/czf_ram_models.f dv/formal/czf_formal_check.f)
TB_RTL_SOURCES := $(shell find rtl -name '*.sv' 2>/dev/null)
TB_BINARY := $(TB_BUILD)/verilator/czf_tb
# Every generated file is compiled on its own, so that a mutant copy, whose RTL differs on one line,
# finds all but a few of its objects in the compiler cache.
TB_VERILATOR_FLAGS := --binary --timing --assert $(VERILATOR_BUILD_JOBS) --output-groups 0 -Wno-fatal \
  --top-module czf_tb

TOP_SEED ?= $(SEED)
TOP_MAX_CYCLES ?= 5000000
TOP_JOBS ?= $(JOBS)
TB_CASE_LIST := $(TB_CASES)/names.txt
TB_MODEL_SOURCES := $(wildcard dv/model/*.py)

.PHONY: tb-verilator tb-sim tb-sim-run cases test-top test-top-sim test-top-random \
  test-top-random-sim

tb-verilator: $(TB_BINARY)

$(TB_BINARY): $(TB_LISTS) $(TB_FILES) $(TB_RTL_LISTS) $(TB_RTL_SOURCES)
	mkdir -p $(TB_BUILD)/verilator
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(addprefix -f ,$(TB_RTL_LISTS)) $(addprefix -f ,$(TB_LISTS)) \
	  -Mdir $(TB_BUILD)/verilator -o czf_tb

# The simulator's own commands come from the tools include.
tb-sim:
	@test -n '$(value sim_lint)' || { echo "sim_lint is not defined"; exit 1; }
	$(call sim_lint,$(addprefix -f ,$(TB_RTL_LISTS)) $(addprefix -f ,$(TB_LISTS)),czf_tb)

# Runs one generated case folder: make tb-sim-run TB_CASE=build/cases/NAME
tb-sim-run:
	@test -n '$(value sim_run)' || { echo "sim_run is not defined"; exit 1; }
	@test -n '$(TB_CASE)' || { echo "TB_CASE is not set"; exit 1; }
	$(call sim_run,$(addprefix -f ,$(TB_RTL_LISTS)) $(addprefix -f ,$(TB_LISTS)) +case=$(TB_CASE) \
	  +seed=$(TOP_SEED) +max_cycles=$(TOP_MAX_CYCLES),czf_tb,$(TOP_SEED))

# CASES
# Every listed case is generated once, into $(TB_CASES), and every run of it in either simulator,
# from zero or from a random start, and under coverage, reads those files. A case that fails to
# generate fails each of its runs.
cases: $(TB_CASE_LIST)

$(TB_CASE_LIST): $(TB_MODEL_SOURCES) dv/tb/run_cases.sh | $(LOGS)
	sh dv/tb/run_cases.sh --generate $(TB_CASES) $(TOP_SEED) $(TOP_JOBS) 2>&1 | tee $(LOGS)/cases.log

# Each case runs once, in the build with coverage counters (dv/cov/coverage.mk), and writes its
# coverage.dat beside its run.log, so that make coverage takes the data of these runs instead of
# running every case again. make test and make test-top always run the cases. Any other goal, make
# coverage among them, takes the runs in $(TB_TOP_RUNS) when they are newer than the testbench and
# the cases, and runs them otherwise.
TB_COVER_BINARY := $(BUILD)/cov/top/czf_tb
TB_TOP_RUNS := $(TB_CASES)/results.txt
TB_TOP_FORCE := $(if $(filter all test test-top,$(or $(MAKECMDGOALS),all)),FORCE)

test-top: $(TB_TOP_RUNS)

$(TB_TOP_RUNS): $(TB_COVER_BINARY) $(TB_CASE_LIST) $(TB_TOP_FORCE) | $(LOGS)
	COV_TB_BINARY=$(TB_COVER_BINARY) sh dv/tb/run_cases.sh dv/cov/cov_tb.sh $(TB_CASES) $(TOP_SEED) \
	  $(TOP_MAX_CYCLES) $(TOP_JOBS) 2>&1 | tee $(LOGS)/test_top.log

# EVENT SIMULATOR
# Each run is a target of its own, so that the runs take the job slots of the make above. A status
# file holds the exit status of its run.
TB_SIM_ARGS = $(addprefix -f ,$(TB_RTL_LISTS)) $(addprefix -f ,$(TB_LISTS))

$(TB_CASES)/%/sim.status: FORCE
	status=0; $(call sim_run,$(TB_SIM_ARGS) +case=$(@D)/ +seed=$(TOP_SEED) \
	  +max_cycles=$(TOP_MAX_CYCLES),czf_tb,$(TOP_SEED)) > $(@D)/sim.log 2>&1 || status=$$?; \
	echo $$status > $@

# Every generated case run again in the event simulator
test-top-sim: $(TB_CASE_LIST) | $(LOGS)
	rm -f $(TB_CASES)/*/sim.status
	+$(MAKE) --no-print-directory -s -k $(call serial_jobs,$(TOP_JOBS)) \
	  $$(sed 's|.*|$(TB_CASES)/&/sim.status|' $(TB_CASE_LIST)) || true
	@passed=0; failed=0; \
	for name in $$(cat $(TB_CASE_LIST)); do \
	  dir=$(TB_CASES)/$$name/; status=$$(cat $${dir}sim.status 2>/dev/null || echo none); \
	  if [ "$$status" = 0 ] && grep -qE '^[0-9]+ passed, 0 failed$$' $${dir}sim.log; then \
	    passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "FAIL $$dir (exit $$status), see $${dir}sim.log"; fi; \
	done; \
	echo "$$passed passed, $$failed failed" | tee $(LOGS)/test_top_sim.log; \
	test $$failed -eq 0 && test $$passed -gt 0

# RANDOM START
# Verilator's default for initial values is unique, so the build of test-top draws every variable
# that has no initial value from +verilator+seed+N when run with +verilator+rand+reset+2. The
# testbench's models and the checkers' start flags set theirs, so only the design starts random.

# Cases that reach every unit, the case whose next weight word no job wrote, random MMSE and fixed
# jobs, random limited jobs and random selection jobs, each run from two fixed random starts
TOP_RANDOM_CASES ?= ppdu_random_200 ppdu_random_alpha_200 job_u4s2_g1024 ppdu_mode_switch \
  reset_mid_job_ppdu reset_first_cycle err_slverr_mid_job err_abort_slow interp_unwritten_next \
  mmse_random_16 limit_random_16 sel_random_16
TOP_RANDOM_STARTS ?= 2 5
TB_RANDOM_CASES ?= $(BUILD)/cases_random
TB_RANDOM_LIST := $(TB_RANDOM_CASES)/names.txt
TB_RANDOM_SIM_RUNS := $(foreach name,$(TOP_RANDOM_CASES),$(foreach start,$(TOP_RANDOM_STARTS), \
  $(TB_RANDOM_CASES)/$(name)/sim_start$(start)))

# The folders of the named cases, linked to the generated files
$(TB_RANDOM_LIST): $(TB_CASE_LIST) FORCE
	sh dv/tb/run_cases.sh --link $(TB_CASES) $(TB_RANDOM_CASES) $(TOP_RANDOM_CASES)

test-top-random: $(TB_BINARY) $(TB_RANDOM_LIST) | $(LOGS)
	sh dv/tb/run_cases.sh $(TB_BINARY) $(TB_RANDOM_CASES) $(TOP_SEED) $(TOP_MAX_CYCLES) \
	  $(TOP_JOBS) '$(TOP_RANDOM_CASES)' '$(TOP_RANDOM_STARTS)' 2>&1 | tee $(LOGS)/test_top_random.log

# The same runs in the event simulator. Only czf_top and what lies below it, the bound checkers
# included, start from two-state random values.
$(TB_RANDOM_CASES)/%.status: FORCE
	status=0; $(call sim_run_random,$(TB_SIM_ARGS) +case=$(@D) +seed=$(TOP_SEED) \
	  +max_cycles=$(TOP_MAX_CYCLES),czf_tb,$(TOP_SEED),$(patsubst sim_start%,%,$(*F)),czf_top) \
	  > $(@:.status=.log) 2>&1 || status=$$?; \
	echo $$status > $@

test-top-random-sim: $(TB_RANDOM_LIST) | $(LOGS)
	rm -f $(addsuffix .status,$(TB_RANDOM_SIM_RUNS))
	+$(MAKE) --no-print-directory -s -k $(call serial_jobs,$(TOP_JOBS)) \
	  $(addsuffix .status,$(TB_RANDOM_SIM_RUNS)) || true
	@passed=0; failed=0; \
	for run in $(TB_RANDOM_SIM_RUNS); do \
	  status=$$(cat $$run.status 2>/dev/null || echo none); \
	  if [ "$$status" = 0 ] && grep -qE '^[0-9]+ passed, 0 failed$$' $$run.log; then \
	    passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "FAIL $$run (exit $$status), see $$run.log"; fi; \
	done; \
	echo "$$passed passed, $$failed failed" | tee $(LOGS)/test_top_random_sim.log; \
	test $$failed -eq 0 && test $$passed -gt 0
