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

.PHONY: tb-verilator tb-sim tb-sim-run test-top test-top-random test-top-random-sim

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

test-top: $(TB_BINARY) | $(LOGS)
	sh dv/tb/run_cases.sh $(TB_BINARY) $(TB_CASES) $(TOP_SEED) $(TOP_MAX_CYCLES) $(TOP_JOBS) \
	  2>&1 | tee $(LOGS)/test_top.log

# Every case that test-top generated, run again in the event simulator
TB_SIM_ARGS = $(addprefix -f ,$(TB_RTL_LISTS)) $(addprefix -f ,$(TB_LISTS))

test-top-sim: test-top | $(LOGS)
	ls -d $(TB_CASES)/*/ | xargs -P $(TOP_JOBS) -I{} sh -c \
	  '$(call sim_run,$(TB_SIM_ARGS) +case={} +seed=$(TOP_SEED) +max_cycles=$(TOP_MAX_CYCLES),czf_tb,$(TOP_SEED)) \
	     > {}sim.log 2>&1; echo "$$? {}"' > $(TB_CASES)/sim_results.txt || true
	@passed=0; failed=0; \
	while read -r status dir; do \
	  if [ "$$status" = 0 ] && grep -qE '^[0-9]+ passed, 0 failed$$' $${dir}sim.log; then \
	    passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "FAIL $$dir (exit $$status), see $${dir}sim.log"; fi; \
	done < $(TB_CASES)/sim_results.txt; \
	echo "$$passed passed, $$failed failed" | tee $(LOGS)/test_top_sim.log; \
	test $$failed -eq 0 && test $$passed -gt 0

# RANDOM START
# Verilator's default for initial values is unique, so the build of test-top draws every variable
# that has no initial value from +verilator+seed+N when run with +verilator+rand+reset+2. The
# testbench's models and the checkers' start flags set theirs, so only the design starts random.

# Cases that reach every unit, and the case whose next weight word no job wrote, each run from two
# fixed random starts
TOP_RANDOM_CASES ?= ppdu_random_200 job_u4s2_g1024 ppdu_mode_switch reset_mid_job_ppdu \
  reset_first_cycle err_slverr_mid_job err_abort_slow interp_unwritten_next
TOP_RANDOM_STARTS ?= 2 5
TB_RANDOM_CASES ?= $(BUILD)/cases_random

test-top-random: $(TB_BINARY) | $(LOGS)
	sh dv/tb/run_cases.sh $(TB_BINARY) $(TB_RANDOM_CASES) $(TOP_SEED) $(TOP_MAX_CYCLES) \
	  $(TOP_JOBS) '$(TOP_RANDOM_CASES)' '$(TOP_RANDOM_STARTS)' 2>&1 | tee $(LOGS)/test_top_random.log

# The same runs in the event simulator, on the cases that test-top-random generated. Only czf_top
# and what lies below it, the bound checkers included, start from two-state random values.
test-top-random-sim: test-top-random | $(LOGS)
	xargs -P $(TOP_JOBS) -L 1 sh -c \
	  '$(call sim_run_random,$(TB_SIM_ARGS) +case=$(TB_RANDOM_CASES)/$$0 +seed=$(TOP_SEED) \
	     +max_cycles=$(TOP_MAX_CYCLES),czf_tb,$(TOP_SEED),$$1,czf_top) \
	     > $(TB_RANDOM_CASES)/$$0/sim_start$$1.log 2>&1; echo "$$? $$0 $$1"' \
	  < $(TB_RANDOM_CASES)/runs.txt > $(TB_RANDOM_CASES)/sim_results.txt || true
	@passed=0; failed=0; \
	while read -r status name start; do \
	  log=$(TB_RANDOM_CASES)/$$name/sim_start$$start.log; \
	  if [ "$$status" = 0 ] && grep -qE '^[0-9]+ passed, 0 failed$$' $$log; then \
	    passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "FAIL $$name start $$start (exit $$status), see $$log"; fi; \
	done < $(TB_RANDOM_CASES)/sim_results.txt; \
	runs=$$(grep -c . $(TB_RANDOM_CASES)/runs.txt); \
	test $$((passed + failed)) -eq $$runs || { echo "$$runs runs listed, $$((passed + failed)) ended"; \
	  failed=$$((runs - passed)); }; \
	echo "$$passed passed, $$failed failed" | tee $(LOGS)/test_top_random_sim.log; \
	test $$failed -eq 0 && test $$passed -gt 0
