# Unit testbench of czf_wprod against reference-model vectors, in Verilator and the event simulator.

WPROD_BUILD := $(BUILD)/wprod
WPROD_VECTORS := $(WPROD_BUILD)/vectors
WPROD_SEED ?= 1
WPROD_COUNT ?= 1500

# Every file of the block list that czf_wprod needs, so that a new part of czf_wprod is picked up
# from the list, then the macro models and the bound checkers that apply.
WPROD_RTL_FILES := $(shell sed -e 's/\#.*//' $(RTL_F) | \
  grep -E '^rtl/(czf_pkg\.sv|arith/|ram/|if/|czf_wprod)') \
  $(shell sed -e 's/\#.*//' $(MODELS_F)) \
  $(shell sed -e 's/\#.*//' $(CHECK_F) | grep -E '/czf_(check|ram|wprod)_')
WPROD_TB_FILES := $(WPROD_RTL_FILES) dv/unit/wprod/czf_wprod_tb.sv
WPROD_MODEL := dv/model/gen_unit_vectors.py dv/model/czf_model.py dv/model/czf_float.py \
  dv/model/czf_channel.py

# The shared packages and interfaces carry constants and members for every unit, so unused
# parameters and interface members not driven by this bench are expected.
WPROD_VERILATOR_FLAGS := --binary --assert --timing -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
  -Wno-UNDRIVEN -Wno-DECLFILENAME $(VERILATOR_BUILD_JOBS) --output-groups 0

.PHONY: test-wprod test-wprod-verilator test-wprod-sim wprod-vectors

test-wprod: test-wprod-verilator test-wprod-sim

wprod-vectors: $(WPROD_VECTORS)/wprod.txt

$(WPROD_VECTORS)/wprod.txt: $(WPROD_MODEL)
	$(PYTHON) dv/model/gen_unit_vectors.py --unit wprod --out $(WPROD_VECTORS) \
	  --seed $(WPROD_SEED) --count $(WPROD_COUNT)

$(WPROD_BUILD)/verilator/czf_wprod_tb: $(WPROD_TB_FILES) $(RTL_F) $(CHECK_F)
	mkdir -p $(WPROD_BUILD)/verilator
	$(VERILATOR) $(WPROD_VERILATOR_FLAGS) $(WPROD_TB_FILES) --top-module czf_wprod_tb \
	  -Mdir $(WPROD_BUILD)/verilator -o czf_wprod_tb > $(WPROD_BUILD)/verilator.log 2>&1 \
	  || { tail -n 40 $(WPROD_BUILD)/verilator.log; exit 1; }

test-wprod-verilator: $(WPROD_BUILD)/verilator/czf_wprod_tb $(WPROD_VECTORS)/wprod.txt | $(LOGS)
	$< +verilator+quiet +vectors=$(WPROD_VECTORS)/wprod.txt +seed=$(WPROD_SEED) 2>&1 | tee $(LOGS)/test_wprod_verilator.log

test-wprod-sim: $(WPROD_VECTORS)/wprod.txt | $(LOGS)
	$(call sim_run,$(WPROD_TB_FILES) +vectors=$(WPROD_VECTORS)/wprod.txt +seed=$(WPROD_SEED),czf_wprod_tb,$(WPROD_SEED)) \
	  2>&1 | tee $(LOGS)/test_wprod_sim.log
