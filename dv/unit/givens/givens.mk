# Unit testbench of czf_givens, included by the top Makefile and run from the repository root.
# The vectors come from the reference model.

GIVENS_BUILD ?= $(BUILD)/givens
GIVENS_VECTORS ?= $(GIVENS_BUILD)/vectors
GIVENS_SEED ?= 1
GIVENS_COUNT ?= 400
GIVENS_TB_F := dv/unit/givens/czf_givens_tb.f
GIVENS_SOURCES := $(GIVENS_TB_F) $(shell sed -e '/^-f/d' $(GIVENS_TB_F) 2>/dev/null)
GIVENS_MODEL := dv/model/gen_unit_vectors.py dv/model/czf_model.py dv/model/czf_channel.py \
	dv/model/czf_float.py

# Class members read through handles and interface signals this unit leaves to others look
# unused to the linter, so those two warnings are off for the testbench build only.
GIVENS_VERILATOR_FLAGS := --binary --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	-Wno-DECLFILENAME $(VERILATOR_BUILD_JOBS) --output-groups 0

.PHONY: test-givens test-givens-verilator test-givens-sim givens-vectors

test-givens: test-givens-verilator test-givens-sim

givens-vectors: $(GIVENS_VECTORS)/givens.txt

$(GIVENS_VECTORS)/givens.txt: $(GIVENS_MODEL)
	$(PYTHON) dv/model/gen_unit_vectors.py --unit givens --out $(GIVENS_VECTORS) \
	  --seed $(GIVENS_SEED) --count $(GIVENS_COUNT)

$(GIVENS_BUILD)/verilator/czf_givens_tb: $(GIVENS_SOURCES)
	mkdir -p $(GIVENS_BUILD)/verilator
	$(VERILATOR) $(GIVENS_VERILATOR_FLAGS) -f $(GIVENS_TB_F) --top-module czf_givens_tb \
	  -Mdir $(GIVENS_BUILD)/verilator -o czf_givens_tb

test-givens-verilator: $(GIVENS_BUILD)/verilator/czf_givens_tb $(GIVENS_VECTORS)/givens.txt | $(LOGS)
	$(GIVENS_BUILD)/verilator/czf_givens_tb +VECTORS=$(GIVENS_VECTORS)/givens.txt \
	  +SEED=$(GIVENS_SEED) 2>&1 | tee $(LOGS)/test_givens_verilator.log

test-givens-sim: $(GIVENS_VECTORS)/givens.txt | $(LOGS)
	$(call sim_run,-f $(GIVENS_TB_F) +VECTORS=$(GIVENS_VECTORS)/givens.txt +SEED=$(GIVENS_SEED),czf_givens_tb,$(GIVENS_SEED)) \
	  2>&1 | tee $(LOGS)/test_givens_sim.log
