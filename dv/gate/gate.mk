# Gate-level checks of the synthesized netlist, outside CI. Run make synth first.

GATE_BUILD ?= $(BUILD)/gate
GATE_NETLIST ?= $(SYN_DIR)/$(TOP)/$(TOP).v
GATE_CASE ?= interp_ng1
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_MAX_CYCLES ?= 2000000

# The netlist holds no package, so the testbench takes czf_pkg from the RTL.
GATE_ARGS = rtl/czf_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) -f $(MODELS_F)
GATE_RESET_TB = dv/common/czf_tb_clock_reset.sv dv/gate/czf_gate_reset_tb.sv

.PHONY: gate-reset gate-reset-rtl gate-top gate-top-x gate-netlist

gate-netlist:
	@test -s $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST): run make synth"; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "no cell models under $(FLOW_HOME)"; exit 1; }

# Every control output low in reset and known after it, from unknown register values
gate-reset: gate-netlist | $(LOGS)
	mkdir -p $(GATE_BUILD)
	$(call sim_gate_run,$(GATE_ARGS) $(GATE_RESET_TB),czf_gate_reset_tb,$(SEED)) \
	  2>&1 | tee $(GATE_BUILD)/reset.log
	grep -qE '^[0-9]+ passed, 0 failed$$' $(GATE_BUILD)/reset.log

# The same check on the RTL, which shows that the testbench itself passes
gate-reset-rtl: | $(LOGS)
	mkdir -p $(GATE_BUILD)
	$(call sim_run,-f $(RTL_F) -f $(MODELS_F) $(GATE_RESET_TB),czf_gate_reset_tb,$(SEED)) \
	  2>&1 | tee $(GATE_BUILD)/reset_rtl.log
	grep -qE '^[0-9]+ passed, 0 failed$$' $(GATE_BUILD)/reset_rtl.log

# One top-level case on the netlist. The bound checkers of the units need the RTL, so only the
# port checker of the testbench runs. gate-top starts the registers from random values, as a
# device does, and gate-top-x starts them unknown, which also fails wherever an unknown value
# reaches an output through logic that the simulator cannot resolve.
GATE_CASE_DIR = $(GATE_BUILD)/$(1)/$(GATE_CASE)

define gate_case
rm -rf $(call GATE_CASE_DIR,$(1))
mkdir -p $(call GATE_CASE_DIR,$(1))
$(PYTHON) dv/model/make_case.py $(GATE_CASE) --out $(call GATE_CASE_DIR,$(1)) --seed $(SEED)
$(call sim_gate_run,$(GATE_ARGS) -f $(TB_F) $(2) +case=$(call GATE_CASE_DIR,$(1)) +seed=$(SEED) \
  +max_cycles=$(GATE_MAX_CYCLES),czf_tb,$(SEED)) 2>&1 | tee $(call GATE_CASE_DIR,$(1))/run.log
grep -qE '^[0-9]+ passed, 0 failed$$' $(call GATE_CASE_DIR,$(1))/run.log
endef

gate-top: gate-netlist | $(LOGS)
	$(call gate_case,random,$(call sim_gate_start,$(SEED)))

gate-top-x: gate-netlist | $(LOGS)
	$(call gate_case,x,)
