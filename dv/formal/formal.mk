# Formal proofs of czf_seq and czf_regs, and their harness benches in the simulator.

FORMAL_BUILD ?= $(BUILD)/formal
# Each proof runs on one core, so its limit grows when fewer cores are shared by more jobs.
FORMAL_TIMEOUT ?= $(shell n=$(JOBS); t=$$(( 7200 / n )); echo $$(( t > 900 ? t : 900 )))
FORMAL_JOBS ?= $(JOBS)
FORMAL_SIM_CYCLES ?= 200000
FORMAL_MODELS_F ?= rtl/czf_ram_models.f
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

.PHONY: formal formal-proofs formal-proofs-log formal-sim formal-sim-log formal-sim-seq \
  formal-sim-regs

# The proofs and the harness benches run side by side.
formal: formal-proofs-log formal-sim-log

formal-proofs-log: | $(LOGS)
	+$(MAKE) --no-print-directory formal-proofs 2>&1 | tee $(LOGS)/test_formal.log

formal-sim-log: | $(LOGS)
	+$(MAKE) --no-print-directory formal-sim 2>&1 | tee $(LOGS)/formal_sim.log

# Each proof is a target of its own, so that the proofs take the job slots of the make above, and
# writes the exit status of its run.
$(FORMAL_BUILD)/%.rc: dv/formal/%.sby FORCE
	@mkdir -p $(FORMAL_BUILD)
	@status=0; timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* $< > $(FORMAL_BUILD)/$*.log 2>&1 \
	  || status=$$?; echo $$status > $@

# Only a PASS counts. A failed, undecided or timed-out proof and a tool error all count as
# failures, and the target then fails. A proof stopped by the wall-clock limit is named as such.
formal-proofs:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.rc $(FORMAL_BUILD)/results.txt
	+@$(MAKE) --no-print-directory -k $(call serial_jobs,$(FORMAL_JOBS)) \
	  $(FORMAL_PROOFS:%=$(FORMAL_BUILD)/%.rc) || true
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  rc=$$(cat $(FORMAL_BUILD)/$$proof.rc 2>/dev/null || echo missing); \
	  status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$$proof.log 2>/dev/null | tail -1 || true); \
	  if [ "$$rc" = 0 ] && [ "$$status" = PASS ]; then passed=$$((passed + 1)); \
	  elif [ "$$rc" = 124 ]; then failed=$$((failed + 1)); \
	    status="LIMIT, stopped by the wall-clock limit of $(FORMAL_TIMEOUT) s"; \
	  else failed=$$((failed + 1)); status="$${status:-NONE} rc=$$rc"; fi; \
	  echo "$$proof $$status" >> $(FORMAL_BUILD)/results.txt; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

formal-sim: formal-sim-seq formal-sim-regs

formal-sim-seq:
	@test -n '$(value sim_run)' || { echo "sim_run is not defined"; exit 1; }
	$(call sim_run,-f dv/formal/czf_seq_fv_tb.f +cycles=$(FORMAL_SIM_CYCLES),czf_seq_fv_tb,$(SEED))

formal-sim-regs:
	@test -n '$(value sim_run)' || { echo "sim_run is not defined"; exit 1; }
	$(call sim_run,-f dv/formal/czf_regs_fv_tb.f -f $(FORMAL_MODELS_F) \
	  +cycles=$(FORMAL_SIM_CYCLES),czf_regs_fv_tb,$(SEED))
