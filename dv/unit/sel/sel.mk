# Unit testbench of czf_sel against reference-model vectors, in Verilator and the event simulator.

SEL_BUILD := $(BUILD)/sel
SEL_VECTORS := $(SEL_BUILD)/vectors
SEL_SEED ?= 1
SEL_COUNT ?= 200
SEL_WIDE_COUNT ?= 80

# Every file of the block list that czf_sel needs, so that a new part of czf_sel is picked up from
# the list, then the macro models and the bound checkers that apply.
SEL_RTL_FILES := $(shell sed -e 's/\#.*//' $(RTL_F) | \
  grep -E '^rtl/(czf_pkg\.sv|arith/|ram/|if/|czf_sel|czf_snr_pow_rom)') \
  $(shell sed -e 's/\#.*//' $(MODELS_F)) \
  $(shell sed -e 's/\#.*//' $(CHECK_F) | grep -E '/czf_(check|ram|sel)_')
SEL_TB_FILES := $(SEL_RTL_FILES) dv/unit/sel/czf_sel_tb.sv
SEL_MODEL := dv/model/gen_sel_vectors.py dv/model/czf_select.py dv/model/czf_model.py \
  dv/model/czf_float.py dv/model/czf_channel.py

# The shared packages and interfaces carry constants and members for every unit, so unused
# parameters and interface members not driven by this bench are expected.
SEL_VERILATOR_FLAGS := --binary --assert --timing -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
  -Wno-UNDRIVEN -Wno-DECLFILENAME $(VERILATOR_BUILD_JOBS) --output-groups 0

.PHONY: test-sel test-sel-verilator test-sel-sim sel-vectors

test-sel: test-sel-verilator test-sel-sim

sel-vectors: $(SEL_VECTORS)/sel.txt

$(SEL_VECTORS)/sel.txt: $(SEL_MODEL)
	$(PYTHON) dv/model/gen_sel_vectors.py --out $(SEL_VECTORS) --seed $(SEL_SEED) --count $(SEL_COUNT) \
	  --wide-count $(SEL_WIDE_COUNT)

$(SEL_BUILD)/verilator/czf_sel_tb: $(SEL_TB_FILES) $(RTL_F) $(CHECK_F)
	mkdir -p $(SEL_BUILD)/verilator
	$(VERILATOR) $(SEL_VERILATOR_FLAGS) $(SEL_TB_FILES) --top-module czf_sel_tb \
	  -Mdir $(SEL_BUILD)/verilator -o czf_sel_tb > $(SEL_BUILD)/verilator.log 2>&1 \
	  || { tail -n 40 $(SEL_BUILD)/verilator.log; exit 1; }

test-sel-verilator: $(SEL_BUILD)/verilator/czf_sel_tb $(SEL_VECTORS)/sel.txt | $(LOGS)
	$< +verilator+quiet +vectors=$(SEL_VECTORS)/sel.txt +seed=$(SEL_SEED) 2>&1 | tee $(LOGS)/test_sel_verilator.log

test-sel-sim: $(SEL_VECTORS)/sel.txt | $(LOGS)
	$(call sim_run,$(SEL_TB_FILES) +vectors=$(SEL_VECTORS)/sel.txt +seed=$(SEL_SEED),czf_sel_tb,$(SEL_SEED)) \
	  2>&1 | tee $(LOGS)/test_sel_sim.log
