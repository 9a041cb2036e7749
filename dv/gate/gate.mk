# Gate-level checks of the synthesized netlist, outside CI. Run make synth first.

GATE_BUILD ?= $(BUILD)/gate
GATE_NETLIST ?= $(SYN_DIR)/$(TOP)/$(TOP).v
GATE_CASE ?= job_u2s4_g1
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_MAX_CYCLES ?= 2000000

# The netlist holds no package, so the testbench takes czf_pkg from the RTL.
GATE_ARGS = rtl/czf_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) -f $(MODELS_F)

.PHONY: gate-reset gate-reset-rtl gate-top gate-netlist

gate-netlist:
	@test -s $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST): run make synth"; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "no cell models under $(FLOW_HOME)"; exit 1; }

# Every control output low in reset and known after it, from unknown register values
gate-reset: gate-netlist | $(LOGS)
	mkdir -p $(GATE_BUILD)
	$(call sim_gate_run,$(GATE_ARGS) dv/gate/czf_gate_reset_tb.sv,czf_gate_reset_tb,$(SEED)) \
	  2>&1 | tee $(GATE_BUILD)/reset.log
	grep -qE '^[0-9]+ passed, 0 failed$$' $(GATE_BUILD)/reset.log

# The same check on the RTL, which shows that the testbench itself passes
gate-reset-rtl: | $(LOGS)
	mkdir -p $(GATE_BUILD)
	$(call sim_run,-f $(RTL_F) -f $(MODELS_F) dv/gate/czf_gate_reset_tb.sv,czf_gate_reset_tb,$(SEED)) \
	  2>&1 | tee $(GATE_BUILD)/reset_rtl.log
	grep -qE '^[0-9]+ passed, 0 failed$$' $(GATE_BUILD)/reset_rtl.log

# One top-level case on the netlist. The bound checkers of the units need the RTL, so only the
# port checker of the testbench runs.
gate-top: gate-netlist | $(LOGS)
	rm -rf $(GATE_BUILD)/$(GATE_CASE)
	mkdir -p $(GATE_BUILD)
	$(PYTHON) dv/model/make_case.py $(GATE_CASE) --out $(GATE_BUILD)/$(GATE_CASE) --seed $(SEED)
	$(call sim_gate_run,$(GATE_ARGS) -f $(TB_F) +case=$(GATE_BUILD)/$(GATE_CASE) +seed=$(SEED) \
	  +max_cycles=$(GATE_MAX_CYCLES),czf_tb,$(SEED)) 2>&1 | tee $(GATE_BUILD)/$(GATE_CASE)/run.log
	grep -qE '^[0-9]+ passed, 0 failed$$' $(GATE_BUILD)/$(GATE_CASE)/run.log
