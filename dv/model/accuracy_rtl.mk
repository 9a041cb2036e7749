# Leakage of the weights that the RTL returns through the tone path

ACCURACY_RTL_BUILD ?= $(BUILD)/accuracy_rtl
ACCURACY_RTL_JOBS ?= 3
ACCURACY_RTL_NTS ?= 8,16
ACCURACY_RTL_GAINS ?= 1.0,1.25
ACCURACY_RTL_MMSE_GAINS ?= 1.25
ACCURACY_RTL_LOG_F := dv/tb/czf_tb_tone_log.f
ACCURACY_RTL_BINARY := $(ACCURACY_RTL_BUILD)/verilator/czf_tb
# The build takes ACCURACY_RTL_JOBS in place of the testbench's own job count, or the slots of a
# parallel make, as the testbench build does.
ACCURACY_RTL_FLAGS := $(subst -j $(JOBS) ,,$(TB_VERILATOR_FLAGS)) $(call serial_jobs,$(ACCURACY_RTL_JOBS))

.PHONY: accuracy-rtl accuracy-rtl-build

accuracy-rtl-build: $(ACCURACY_RTL_BINARY)

# The testbench is built again with the tone log bound into czf_top.
$(ACCURACY_RTL_BINARY): $(TB_LISTS) $(TB_FILES) $(TB_RTL_LISTS) $(TB_RTL_SOURCES) $(ACCURACY_RTL_LOG_F) \
  $(shell cat $(ACCURACY_RTL_LOG_F))
	mkdir -p $(ACCURACY_RTL_BUILD)/verilator
	$(VERILATOR) $(ACCURACY_RTL_FLAGS) $(addprefix -f ,$(TB_RTL_LISTS)) $(addprefix -f ,$(TB_LISTS)) \
	  -f $(ACCURACY_RTL_LOG_F) -Mdir $(ACCURACY_RTL_BUILD)/verilator -o czf_tb

accuracy-rtl: $(ACCURACY_RTL_BINARY) | $(LOGS)
	$(PYTHON) dv/model/accuracy_rtl.py --binary $(ACCURACY_RTL_BINARY) \
	  --out $(ACCURACY_RTL_BUILD)/cases --jobs $(ACCURACY_RTL_JOBS) --gains $(ACCURACY_RTL_GAINS) --nts $(ACCURACY_RTL_NTS) \
	  --mmse-gains "$(ACCURACY_RTL_MMSE_GAINS)" \
	  2>&1 | tee $(LOGS)/accuracy_rtl.log
