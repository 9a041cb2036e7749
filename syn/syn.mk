# Synthesis and layout. Include after tools/tools.mk, with BUILD, TOP and RTL_F set.

FLOW_HOME ?= /opt/orfs/flow
SYN_DIR := $(BUILD)/syn
SYN_SDC := syn/constraints.sdc
SYN_CONFIG := $(abspath syn/config.mk)
SYN_UNITS := czf_regs czf_jobctl czf_rdma czf_unpack czf_givens czf_gram czf_gj czf_wprod \
	czf_wmem czf_seq czf_tone
PNR_TIMEOUT ?= 4h

# The stock flow's make, clear of the flags and variables of this make
ORFS = env MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG)
orfs_value = $(shell $(ORFS) DESIGN_NAME=$(TOP) WORK_HOME=$(abspath $(SYN_DIR)) print-$(1) | \
	sed -n 's/^$(1): //p')

# Slow-corner Liberty with the macros last, and the cells that the platform bars
SYN_LIBERTY = $(call orfs_value,WC_LIB_FILES)
SYN_DONT_USE = $(call orfs_value,DONT_USE_CELLS)

# The block's file list, else the unit's own, else the packages, interfaces and
# top file, with the RTL folders searched by module name for the rest
syn_list = $(firstword $(wildcard $(RTL_F) rtl/$(1).f) $(SYN_DIR)/lists/$(1).f)

# A synthesis summary that lacks a figure fails.
syn_check = for key in cells area worst_path_estimate worst_path_ideal estimate; do \
	  grep -q "^$$key " $(1)/summary.txt || { echo "$(1): no $$key in the summary"; exit 1; }; \
	done; cat $(1)/summary.txt

.PHONY: synth synth-% pnr-% FORCE
.PRECIOUS: $(SYN_DIR)/lists/%.f

$(SYN_DIR)/lists/%.f: FORCE
	mkdir -p $(@D)
	ls rtl/czf_pkg.sv rtl/*/czf_*_pkg.sv rtl/czf_*_pkg.sv rtl/if/*.sv > $@
	find rtl -name '$*.sv' >> $@
	printf -- '-y %s\n' rtl rtl/arith rtl/ram >> $@

# SYNTHESIS
# The full design keeps each unit as a module, so that cells and area are given per unit.
synth: $(call syn_list,$(TOP))
	rm -rf $(SYN_DIR)/$(TOP)
	$(call synth_run,$(TOP),$(call syn_list,$(TOP)),$(SYN_DIR)/$(TOP),$(SYN_LIBERTY),$(SYN_DONT_USE),$(SYN_SDC),$(SYN_UNITS),0)
	$(call syn_check,$(SYN_DIR)/$(TOP))
	for unit in $(SYN_UNITS); do \
	  grep -q "^unit $$unit .* worst_path_ideal " $(SYN_DIR)/$(TOP)/summary.txt || \
	  { echo "no figures for $$unit"; exit 1; }; \
	done

synth-%: $(SYN_DIR)/lists/%.f
	rm -rf $(SYN_DIR)/$*
	$(call synth_run,$*,$(call syn_list,$*),$(SYN_DIR)/$*,$(SYN_LIBERTY),$(SYN_DONT_USE),$(SYN_SDC),,0)
	$(call syn_check,$(SYN_DIR)/$*)

# LAYOUT
# Synthesis, then the stock flow from that netlist to a routed design, then the checks. Each check
# writes one line that ends in PASS or FAIL, and a check that leaves no line fails.
PNR_CHECKS := 7

pnr-%: $(SYN_DIR)/lists/%.f
	rm -rf $(SYN_DIR)/$*
	$(call synth_run,$*,$(call syn_list,$*),$(SYN_DIR)/$*,$(SYN_LIBERTY),$(SYN_DONT_USE),$(SYN_SDC),,1)
	$(call syn_check,$(SYN_DIR)/$*)
	timeout $(PNR_TIMEOUT) $(ORFS) DESIGN_NAME=$* WORK_HOME=$(abspath $(SYN_DIR)/$*/flow) \
	  VERILOG_FILES=$(abspath $(SYN_DIR)/$*/$*.v) SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$*/$*.v) \
	  $(PNR_FLOW_VARS) finish > $(SYN_DIR)/$*/flow.log 2>&1 || \
	  { tail -n 30 $(SYN_DIR)/$*/flow.log; false; }
	$(ORFS) DESIGN_NAME=$* WORK_HOME=$(abspath $(SYN_DIR)/$*/flow) $(PNR_FLOW_VARS) \
	  PNR_REPORT=$(abspath $(SYN_DIR)/$*/pnr.rpt) RUN_SCRIPT=$(abspath syn/pnr_report.tcl) \
	  run > $(SYN_DIR)/$*/pnr_report.log 2>&1 || true
	if $(call equiv_run,$*,$(SYN_DIR)/$*,$(SYN_DIR)/$*/flow/results/asap7/$*/base/6_final.v,$(SYN_DIR)/$*/equiv,$(SYN_LIBERTY)); \
	then echo "equivalence    routed netlist and RTL PASS"; \
	else echo "equivalence    routed netlist and RTL FAIL"; fi >> $(SYN_DIR)/$*/pnr.rpt
	cat $(SYN_DIR)/$*/pnr.rpt
	test $$(grep -c ' PASS$$' $(SYN_DIR)/$*/pnr.rpt) -eq $(PNR_CHECKS)

FORCE:
