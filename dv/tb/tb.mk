TB_BUILD ?= $(BUILD)/tb
TB_CASES ?= $(BUILD)/cases
TB_F := dv/tb/czf_tb.f
TB_FILES := $(shell cat $(TB_F))
TB_RTL_LISTS ?= rtl/czf_top.f $(wildcard rtl/czf_check.f rtl/czf_ram_models.f dv/formal/czf_formal_check.f)
TB_RTL_SOURCES := $(shell find rtl -name '*.sv' 2>/dev/null)
TB_BINARY := $(TB_BUILD)/verilator/czf_tb
TB_VERILATOR_FLAGS := --binary --timing --assert -j 0 -Wno-fatal --top-module czf_tb

TOP_SEED ?= $(SEED)
TOP_MAX_CYCLES ?= 5000000
TOP_JOBS ?= $(JOBS)

.PHONY: tb-verilator tb-sim tb-sim-run test-top

tb-verilator: $(TB_BINARY)

$(TB_BINARY): $(TB_F) $(TB_FILES) $(TB_RTL_LISTS) $(TB_RTL_SOURCES)
	mkdir -p $(TB_BUILD)/verilator
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(addprefix -f ,$(TB_RTL_LISTS)) -f $(TB_F) \
	  -Mdir $(TB_BUILD)/verilator -o czf_tb

# The simulator's own commands come from the tools include.
tb-sim:
	@test -n '$(value sim_lint)' || { echo "sim_lint is not defined"; exit 1; }
	$(call sim_lint,$(addprefix -f ,$(TB_RTL_LISTS)) -f $(TB_F),czf_tb)

# Runs one generated case folder: make tb-sim-run TB_CASE=build/cases/NAME
tb-sim-run:
	@test -n '$(value sim_run)' || { echo "sim_run is not defined"; exit 1; }
	@test -n '$(TB_CASE)' || { echo "TB_CASE is not set"; exit 1; }
	$(call sim_run,$(addprefix -f ,$(TB_RTL_LISTS)) -f $(TB_F) +case=$(TB_CASE) \
	  +seed=$(TOP_SEED) +max_cycles=$(TOP_MAX_CYCLES),czf_tb,$(TOP_SEED))

test-top: $(TB_BINARY) | $(LOGS)
	sh dv/tb/run_cases.sh $(TB_BINARY) $(TB_CASES) $(TOP_SEED) $(TOP_MAX_CYCLES) $(TOP_JOBS) \
	  2>&1 | tee $(LOGS)/test_top.log
