# Unit testbench of czf_gj against reference-model vectors, in Verilator and the event simulator.

GJ_BUILD := $(BUILD)/gj
GJ_VECTORS := $(GJ_BUILD)/vectors
GJ_SEED ?= 1
GJ_COUNT ?= 400
GJ_RTL_FILES := $(shell sed -e 's/\#.*//' rtl/czf_arith.f rtl/czf_ram.f rtl/czf_ram_models.f) \
  rtl/if/czf_jobcfg_if.sv rtl/if/czf_gmat_if.sv rtl/if/czf_ginv_if.sv \
  rtl/czf_gj_pe.sv rtl/czf_gj_load.sv rtl/czf_gj_array.sv rtl/czf_gj_pivot.sv rtl/czf_gj_drain.sv \
  rtl/czf_gj.sv rtl/check/czf_check_reset.sv rtl/check/czf_gj_check.sv
GJ_TB_FILES := $(GJ_RTL_FILES) dv/unit/gj/czf_gj_tb.sv
GJ_MODEL := dv/model/gen_unit_vectors.py dv/model/czf_model.py dv/model/czf_float.py

# The shared packages and interfaces carry constants and members for every unit, so unused
# parameters and interface members not driven by this bench are expected.
GJ_VERILATOR_FLAGS := --binary --assert --timing -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
  -Wno-UNDRIVEN $(VERILATOR_BUILD_JOBS) --output-groups 0

.PHONY: test-gj test-gj-verilator test-gj-sim

test-gj: test-gj-verilator test-gj-sim

$(GJ_VECTORS)/gj.txt: $(GJ_MODEL)
	$(PYTHON) dv/model/gen_unit_vectors.py --unit gj --out $(GJ_VECTORS) --seed $(GJ_SEED) \
	  --count $(GJ_COUNT)

$(GJ_BUILD)/verilator/czf_gj_tb: $(GJ_TB_FILES)
	mkdir -p $(GJ_BUILD)/verilator
	$(VERILATOR) $(GJ_VERILATOR_FLAGS) $(GJ_TB_FILES) --top-module czf_gj_tb \
	  -Mdir $(GJ_BUILD)/verilator -o czf_gj_tb > $(GJ_BUILD)/verilator.log 2>&1 \
	  || { tail -n 40 $(GJ_BUILD)/verilator.log; exit 1; }

test-gj-verilator: $(GJ_BUILD)/verilator/czf_gj_tb $(GJ_VECTORS)/gj.txt | $(LOGS)
	$< +vectors=$(GJ_VECTORS)/gj.txt +seed=$(GJ_SEED) 2>&1 | tee $(LOGS)/test_gj_verilator.log

test-gj-sim: $(GJ_VECTORS)/gj.txt | $(LOGS)
	$(call sim_run,$(GJ_TB_FILES) +vectors=$(GJ_VECTORS)/gj.txt +seed=$(GJ_SEED),czf_gj_tb,$(GJ_SEED)) \
	  2>&1 | tee $(LOGS)/test_gj_sim.log
