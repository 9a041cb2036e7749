# Commands of the simulator, synthesis, place-and-route and equivalence tools.
# Everything else in the build refers to these through the variables below.

POPPY ?= poppy
GATESYN ?= gatesyn
EQCHECK ?= eqcheck
LAYPNR ?= /usr/local/bin/laypnr

# $(call sim_run,ARGS,TOP,SEED): compile and run at once in the event simulator
sim_run = $(POPPY) sim $(1) --top $(2) --seed $(3)

# $(call sim_run_random,ARGS,TOP,SEED,START_SEED,MODULE): sim_run with every instance of MODULE,
# and all below it, starting from two-state values drawn from START_SEED
sim_run_random = $(POPPY) sim $(1) --top $(2) --seed $(3) --two-state=random:$(4) --two-state-module $(5)

# $(call sim_gate_run,ARGS,TOP,SEED): a netlist with the kit's cell models, timing checks and
# path delays off, from unknown register values
SIM_GATE_THREADS ?= 3
sim_gate_run = $(POPPY) sim $(1) --top $(2) --seed $(3) -nospecify --threads $(SIM_GATE_THREADS)

# $(call sim_gate_start,SEED): registers of the cell models start from values drawn from SEED
sim_gate_start = -initreg random:$(1)

# $(call sim_lint,ARGS,TOP): compile only
sim_lint = $(POPPY) sim $(1) --top $(2) --lint-only

# $(call elab_check,TOP,FILELIST,TRUSTED_FILES): read the design as synthesis does and refuse
# latches, combinational loops, undriven and multiply driven nets
elab_check = $(GATESYN) lint --top $(1) --rules chip --no-latches --portable \
	$(foreach trusted,$(3),--ours $(trusted)) -f $(2)

SIM_NAME := Poppy
ELAB_NAME := gatesyn

# SYNTHESIS, LAYOUT AND EQUIVALENCE
# $(call synth_run,TOP,FILELIST,OUTDIR,LIBERTY,DONT_USE,SDC,KEPT_MODULES,STAGES,PARAMETERS):
# synthesize at the corner of LIBERTY and write OUTDIR/summary.txt; STAGES=1 also writes the
# reference and the stages for the equivalence check; PARAMETERS are NAME=VALUE words for TOP
synth_run = mkdir -p $(3) && \
	{ $(GATESYN) tools/synth.tcl -top $(1) -list $(2) -out $(3) -libs "$(4)" -dont_use "$(5)" \
	  -sdc $(6) -keep "$(7)" -stages $(8) -params "$(9)" > $(3)/synth.log 2>&1 || \
	  { tail -n 20 $(3)/synth.log; false; }; } && \
	sed -n 's/^Note: \[FLOW-040\] /estimate /p' $(3)/synth.log >> $(3)/summary.txt

# Variables for the stock flow's make call
PNR_FLOW_VARS = OPENROAD_EXE=$(LAYPNR)

# $(call equiv_run,TOP,SYNTH_OUTDIR,NETLIST,WORKDIR,LIBERTY): prove NETLIST equal to the RTL
# reference written by synth_run; only exit 0 passes
EQUIV_WALL_S ?= 1800
equiv_run = EQCHECK=$(EQCHECK) tools/equiv.sh $(1) $(2) $(3) $(4) $(EQUIV_WALL_S) $(5)
