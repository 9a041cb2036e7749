# Formal proofs of czf_seq and czf_regs, and their harness benches in the simulator.

FORMAL_BUILD ?= $(BUILD)/formal
# Each proof runs on one core, so its limit grows when fewer cores are shared by more jobs.
FORMAL_TIMEOUT ?= $(shell n=$(JOBS); t=$$(( 7200 / n )); echo $$(( t > 900 ? t : 900 )))
FORMAL_JOBS ?= $(JOBS)
FORMAL_SIM_CYCLES ?= 200000
FORMAL_MODELS_F ?= rtl/czf_ram_models.f
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

.PHONY: formal formal-proofs formal-sim formal-sim-seq formal-sim-regs

formal: | $(LOGS)
	$(MAKE) --no-print-directory formal-proofs 2>&1 | tee $(LOGS)/test_formal.log
	$(MAKE) --no-print-directory formal-sim 2>&1 | tee $(LOGS)/formal_sim.log

# Only a PASS counts. A failed, undecided or timed-out proof and a tool error all count as
# failures, and the target then fails.
formal-proofs:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.rc $(FORMAL_BUILD)/results.txt
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  'timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/{} dv/formal/{}.sby \
	     > $(FORMAL_BUILD)/{}.log 2>&1; echo $$? > $(FORMAL_BUILD)/{}.rc' || true
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  rc=$$(cat $(FORMAL_BUILD)/$$proof.rc 2>/dev/null || echo missing); \
	  status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$$proof.log 2>/dev/null | tail -1 || true); \
	  if [ "$$rc" = 0 ] && [ "$$status" = PASS ]; then passed=$$((passed + 1)); \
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
