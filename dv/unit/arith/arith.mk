# Float-unit testbench, run in Verilator and in the event simulator.

ARITH_BUILD := $(BUILD)/arith
ARITH_VECTORS := $(ARITH_BUILD)/vectors
ARITH_SEED ?= 1
ARITH_COUNT ?= 5000
ARITH_TB_FILES := $(shell sed -e 's/\#.*//' rtl/czf_arith.f) dv/unit/arith/czf_arith_tb.sv

# UNUSEDPARAM is off because the shared packages hold constants for every unit.
ARITH_VERILATOR_FLAGS := --binary --assert -Wall -Wno-UNUSEDPARAM $(VERILATOR_BUILD_JOBS) \
  --output-groups 0

.PHONY: test-arith test-arith-verilator test-arith-sim

test-arith: test-arith-verilator test-arith-sim

$(ARITH_VECTORS)/fadd.txt: dv/model/gen_arith_vectors.py dv/model/czf_float.py
	$(PYTHON) dv/model/gen_arith_vectors.py --out $(ARITH_VECTORS) --seed $(ARITH_SEED) --count $(ARITH_COUNT)

$(ARITH_BUILD)/verilator/czf_arith_tb: $(ARITH_TB_FILES)
	mkdir -p $(ARITH_BUILD)/verilator
	$(VERILATOR) $(ARITH_VERILATOR_FLAGS) $(ARITH_TB_FILES) --top-module czf_arith_tb \
	  -Mdir $(ARITH_BUILD)/verilator -o czf_arith_tb > $(ARITH_BUILD)/verilator.log 2>&1 \
	  || { tail -n 40 $(ARITH_BUILD)/verilator.log; exit 1; }

test-arith-verilator: $(ARITH_BUILD)/verilator/czf_arith_tb $(ARITH_VECTORS)/fadd.txt | $(LOGS)
	$< +VECTORS=$(ARITH_VECTORS) 2>&1 | tee $(LOGS)/test_arith_verilator.log

test-arith-sim: $(ARITH_VECTORS)/fadd.txt | $(LOGS)
	$(call sim_run,$(ARITH_TB_FILES),czf_arith_tb,$(ARITH_SEED)) +VECTORS=$(ARITH_VECTORS) \
	  2>&1 | tee $(LOGS)/test_arith_sim.log
