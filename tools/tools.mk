# Commands of the simulator, synthesis, place-and-route and equivalence tools.
# Everything else in the build refers to these through the variables below.

POPPY ?= poppy
GATESYN ?= gatesyn
EQCHECK ?= eqcheck
LAYPNR ?= /usr/local/bin/laypnr

# $(call sim_run,ARGS,TOP,SEED): compile and run at once in the event simulator
sim_run = $(POPPY) sim $(1) --top $(2) --seed $(3)

# $(call sim_lint,ARGS,TOP): compile only
sim_lint = $(POPPY) sim $(1) --top $(2) --lint-only

# $(call elab_check,TOP,FILELIST,TRUSTED_FILES): read the design as synthesis does and refuse
# latches, combinational loops, undriven and multiply driven nets
elab_check = $(GATESYN) lint --top $(1) --rules chip --no-latches --portable \
	$(foreach trusted,$(3),--ours $(trusted)) -f $(2)

SIM_NAME := Poppy
ELAB_NAME := gatesyn
