# Synthesis and layout. Include after tools/tools.mk, with BUILD, TOP and RTL_F set.

FLOW_HOME ?= /opt/orfs/flow
SYN_DIR := $(BUILD)/syn
SYN_SDC := syn/constraints.sdc
SYN_CONFIG := $(abspath syn/config.mk)
SYN_UNITS := czf_regs czf_jobctl czf_rdma czf_unpack czf_givens czf_gram czf_sel czf_gj \
	czf_wprod czf_wmem czf_winterp czf_seq czf_tone
PNR_TIMEOUT ?= 4h
NUM_CORES ?= 4

# The stock flow's make, clear of the flags and variables of this make
ORFS = env MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
	NUM_CORES=$(NUM_CORES)
orfs_value = $(shell $(ORFS) DESIGN_NAME=$(TOP) WORK_HOME=$(abspath $(SYN_DIR)) print-$(1) | \
	sed -n 's/^$(1): //p')

# Slow-corner Liberty with the macros last, and the cells that the platform bars
SYN_LIBERTY = $(call orfs_value,WC_LIB_FILES)
SYN_DONT_USE = $(call orfs_value,DONT_USE_CELLS)

# The unit's own file list, else the block's where it holds the unit, else the packages,
# interfaces and top file, with the RTL folders searched by module name for the rest (for a
# layout top outside the block)
syn_list = $(firstword $(wildcard rtl/$(1).f) $(if $(shell grep -s '/$(1)\.sv$$' $(RTL_F)),$(RTL_F)) \
	$(SYN_DIR)/lists/$(1).f)

# A synthesis summary that lacks a figure fails.
syn_check = for key in cells area worst_path_estimate worst_path_ideal estimate; do \
	  grep -q "^$$key " $(1)/summary.txt || { echo "$(1): no $$key in the summary"; exit 1; }; \
	done; cat $(1)/summary.txt

# The slack of the layout estimate must not be negative, because no other run times the paths
# between units. Layout times each unit on its own, so its rules leave this check out.
syn_slack_check = slack=$$(sed -n 's/^worst_path_estimate .* slack \([-+0-9.]*\)$$/\1/p' \
	  $(1)/summary.txt); \
	test -n "$$slack" || { echo "$(1): no slack in the worst_path_estimate line"; exit 1; }; \
	awk -v slack="$$slack" 'BEGIN { exit !(slack + 0 >= 0) }' || \
	{ echo "$(1): worst path estimate slack $$slack ps is negative"; exit 1; }; \
	echo "$(1): worst path estimate slack $$slack ps"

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
	$(call syn_slack_check,$(SYN_DIR)/$(TOP))

synth-%: $(SYN_DIR)/lists/%.f
	rm -rf $(SYN_DIR)/$*
	$(call synth_run,$*,$(call syn_list,$*),$(SYN_DIR)/$*,$(SYN_LIBERTY),$(SYN_DONT_USE),$(SYN_SDC),,0)
	$(call syn_check,$(SYN_DIR)/$*)
	$(call syn_slack_check,$(SYN_DIR)/$*)

# LAYOUT
# Every unit of czf_top is laid out on its own, from the one config and SDC. A unit past
# PNR_MAX_CELLS is refused, because the router would take hours on it, and is laid out by the
# parts that PNR_PARTS_UNIT names instead. czf_wprod holds only its parts and their connections,
# so its parts cover all of its logic.
PNR_MAX_CELLS ?= 150000
PNR_PARTS_czf_wprod := czf_wprod_ctl czf_wprod_w czf_wprod_resid czf_wprod_fix czf_wprod_norm \
	czf_wprod_limit czf_wprod_out czf_wprod_store czf_wprod_transpose czf_wprod_wrows \
	czf_wprod_collect
# The weight memory at full depth is 96 macros, so layout takes czf_wmem_layout, whose 64-word
# banks keep the full width, the macro shape and the tiling across the word.
PNR_PARTS_czf_wmem := czf_wmem_layout
# czf_tone holds its two antenna halves, the marker delay line and the OR of their saturation
# flags. Both halves are czf_tone_half with the same parameters, so one layout stands for both.
PNR_PARTS_czf_tone := czf_tone_half
# czf_winterp holds only its two antenna halves, both czf_winterp_half with the same parameters.
PNR_PARTS_czf_winterp := czf_winterp_half
# czf_sel holds only the instances of its parts and the OR of their overflow flags.
PNR_PARTS_czf_sel := czf_sel_load czf_sel_dot czf_sel_update czf_sel_energy czf_sel_metric \
	czf_sel_ctl czf_sel_rows
PNR_UNITS := $(foreach unit,$(SYN_UNITS),$(or $(PNR_PARTS_$(unit)),$(unit)))
PNR_TABLE = $(PYTHON) syn/pnr_table.py

# Settings of the stock flow for one unit, each with its reason.
# Units whose ports drive macro data pins straight need a hold buffer on each such pin: the
# reduced weight memory, the store of czf_wprod once it is a RAM, and the row store of czf_sel,
# whose write select is the only logic between its ports and the macros.
PNR_VARS_czf_wprod_store := POST_CTS_TCL=$(abspath syn/hold_repair.tcl)
PNR_VARS_czf_sel_rows := POST_CTS_TCL=$(abspath syn/hold_repair.tcl)
# The 48 macros of czf_wmem_layout, with a 2 um halo, close the die edges in rows 2 um apart and
# global routing stops on congestion. The platform's 10 um halo and a larger die open channels
# between them for the 7,711 ports and the macro pins.
PNR_VARS_czf_wmem_layout := POST_CTS_TCL=$(abspath syn/hold_repair.tcl) MACRO_PLACE_HALO='10 10' \
	CORE_UTILIZATION=30
# czf_jobctl takes the job word in and gives it out, 3,498 pins, more than the edge of a die at
# 40% takes.
PNR_VARS_czf_jobctl := CORE_UTILIZATION=30
# czf_unpack has 2,666 pins with the job word and the report, descriptor and angle ports, a few
# more than the edge of a die at 40% takes.
PNR_VARS_czf_unpack := CORE_UTILIZATION=30

# The routed design's checks and the equivalence proof, each one line of pnr.rpt. The reader
# judges the lines and fails on any that is missing, unparsed or not met.
define pnr_checks
$(ORFS) DESIGN_NAME=$* WORK_HOME=$(abspath $(SYN_DIR)/$*/flow) $(PNR_FLOW_VARS) $(PNR_VARS_$*) \
  PNR_REPORT=$(abspath $(SYN_DIR)/$*/pnr.rpt) RUN_SCRIPT=$(abspath syn/pnr_report.tcl) \
  run > $(SYN_DIR)/$*/pnr_report.log 2>&1 || true
start=$$(date +%s); \
$(call equiv_run,$*,$(SYN_DIR)/$*,$(SYN_DIR)/$*/flow/results/asap7/$*/base/6_final.v,$(SYN_DIR)/$*/equiv,$(SYN_LIBERTY)) \
  && status=0 || status=$$?; \
printf '%-14s exit %s %s\n' equivalence $$status $$(test $$status = 0 && echo PASS || echo FAIL) \
  >> $(SYN_DIR)/$*/pnr.rpt; \
printf '%-14s %s s\n' "time proof" $$(( $$(date +%s) - start )) >> $(SYN_DIR)/$*/pnr.rpt
endef

.PHONY: pnr pnr-table pnr-check-%

pnr:
	$(MAKE) -k $(addprefix pnr-,$(PNR_UNITS)) || true
	$(PNR_TABLE) $(addprefix $(SYN_DIR)/,$(PNR_UNITS))

# The table of every unit from the results on disk, with no new run
pnr-table:
	$(PNR_TABLE) $(addprefix $(SYN_DIR)/,$(PNR_UNITS))

# A unit laid out by its parts
define pnr_parts_rule
pnr-$(1):
	$$(MAKE) -k $$(addprefix pnr-,$$(PNR_PARTS_$(1))) || true
	$$(PNR_TABLE) $$(addprefix $$(SYN_DIR)/,$$(PNR_PARTS_$(1)))
endef
$(foreach unit,$(SYN_UNITS),$(if $(PNR_PARTS_$(unit)),$(eval $(call pnr_parts_rule,$(unit)))))

pnr-%: $(SYN_DIR)/lists/%.f
	rm -rf $(SYN_DIR)/$*
	start=$$(date +%s); \
	$(call synth_run,$*,$(call syn_list,$*),$(SYN_DIR)/$*,$(SYN_LIBERTY),$(SYN_DONT_USE),$(SYN_SDC),,1,$(SYN_PARAMS_$*)); \
	printf '%-14s %s s\n' "time synthesis" $$(( $$(date +%s) - start )) > $(SYN_DIR)/$*/pnr.rpt
	$(call syn_check,$(SYN_DIR)/$*)
	cells=$$(sed -n 's/^cells //p' $(SYN_DIR)/$*/summary.txt); \
	test "$$cells" -le $(PNR_MAX_CELLS) || \
	{ echo "$* has $$cells cells, past $(PNR_MAX_CELLS): lay it out by its parts"; exit 1; }
	start=$$(date +%s); \
	timeout $(PNR_TIMEOUT) $(ORFS) DESIGN_NAME=$* WORK_HOME=$(abspath $(SYN_DIR)/$*/flow) \
	  VERILOG_FILES=$(abspath $(SYN_DIR)/$*/$*.v) SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$*/$*.v) \
	  $(PNR_FLOW_VARS) $(PNR_VARS_$*) finish > $(SYN_DIR)/$*/flow.log 2>&1 && status=0 || status=$$?; \
	last=$$(ls -t $(SYN_DIR)/$*/flow/logs/asap7/$*/base/ 2> /dev/null | head -n 1) || true; \
	if test $$status = 0; then echo "flow           finished PASS"; \
	else echo "flow           stopped at $${last%%.*} (exit $$status) FAIL"; fi >> $(SYN_DIR)/$*/pnr.rpt; \
	printf '%-14s %s s\n' "time layout" $$(( $$(date +%s) - start )) >> $(SYN_DIR)/$*/pnr.rpt
	$(pnr_checks)
	$(PNR_TABLE) $(SYN_DIR)/$*

# The checks again on a layout that is already there
pnr-check-%:
	sed -i -e '/^time proof/d' -e '/^flow /!{/^time /!d}' $(SYN_DIR)/$*/pnr.rpt
	$(pnr_checks)
	$(PNR_TABLE) $(SYN_DIR)/$*

FORCE:
