# Cleat-ZFBF build and test entry points.

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
LOGS := $(BUILD)/logs
SEED ?= 1
PYTHON ?= python3
JOBS ?= $(shell nproc)

# $(call serial_jobs,N): -j N for a make or a Verilator build below a serial make. Below a parallel
# make they take their jobs from its shared slots instead.
serial_jobs = $(if $(filter -j%,$(MAKEFLAGS)),,-j $(1))
VERILATOR_BUILD_JOBS = $(call serial_jobs,$(JOBS))

include tools/tools.mk

TOP := czf_top
RTL_F := rtl/czf_top.f
CHECK_F := rtl/czf_check.f
MODELS_F := rtl/czf_ram_models.f
MACRO_MODELS := $(shell sed -e 's/\#.*//' $(MODELS_F) 2>/dev/null)

# Synthesis and layout need TOP and RTL_F.
include syn/syn.mk

VERILATOR ?= verilator
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_SOURCES := $(shell find rtl -name '*.sv' | sort)

.PHONY: all lint lint-format check-tables test elab model benches clean ci FORCE

all: lint test elab

$(LOGS):
	mkdir -p $@

FORCE:

# LINT
# A layout top stands for its unit in layout, so the unit's checkers must bind into it as well.
# Its interface ports have no driver and it uses few of the package constants, so Verilator gives
# only its default warnings there, and slang is told to accept interface ports at the top.
LAYOUT_TOPS := $(basename $(notdir $(wildcard rtl/layout/*.sv)))

define lint_layout
	$(VERILATOR) --lint-only --top-module $(1) \
	  -f $(RTL_F) -f $(CHECK_F) -f $(MODELS_F) rtl/layout/$(1).sv 2>&1 | tee $(LOGS)/lint_$(1).log
	$(SLANG) --allow-toplevel-iface-ports --top $(1) \
	  -f $(RTL_F) -f $(CHECK_F) -f $(MODELS_F) rtl/layout/$(1).sv 2>&1 | tee $(LOGS)/lint_$(1)_slang.log

endef

# The block with the macro models standing in for the PDK's macros, then the simulation build with
# the bound checkers.
lint: | $(LOGS)
	$(VERILATOR_LINT) $(TOP) -f $(RTL_F) -f $(MODELS_F) 2>&1 | tee $(LOGS)/lint_verilator.log
	$(SLANG) --top $(TOP) -f $(RTL_F) -f $(MODELS_F) 2>&1 | tee $(LOGS)/lint_slang.log
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP) \
	  -f $(RTL_F) -f $(CHECK_F) -f $(MODELS_F) 2>&1 | tee $(LOGS)/lint_sim.log
	$(SLANG) --top $(TOP) -f $(RTL_F) -f $(CHECK_F) -f $(MODELS_F) 2>&1 | tee $(LOGS)/lint_sim_slang.log
	$(foreach top,$(LAYOUT_TOPS),$(call lint_layout,$(top)))
	$(MAKE) --no-print-directory lint-format 2>&1 | tee $(LOGS)/lint_format.log
	$(MAKE) --no-print-directory check-tables 2>&1 | tee $(LOGS)/lint_tables.log

# Every RTL file must be as the formatter writes it, with its default settings.
lint-format:
	@bad=0; for file in $(FORMAT_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; bad=1; }; \
	done; \
	test $$bad -eq 0 && echo "$(words $(FORMAT_SOURCES)) files formatted"

# Every generated table is written again by its script into the build folder and must equal the
# committed file. A missing script, a script that fails and any difference all fail the check.
TABLE_GENERATORS := rtl/gen/gen_sincos_rom.py:rtl/czf_sincos_rom.sv \
  rtl/gen/gen_snr_rom.py:rtl/czf_snr_rom.sv rtl/gen/gen_snr_pow_rom.py:rtl/czf_snr_pow_rom.sv
# Scripts that write a folder, each with the committed tables it writes there. A listed table that
# the script no longer writes, and a file that it writes beyond the list, also fail.
TABLE_FOLDER_GENERATORS := \
  rtl/arith/gen/czf_seed_tables.py:rtl/arith/czf_frecip_seed.sv,rtl/arith/czf_frsqrt_seed.sv
TABLE_BUILD := $(BUILD)/tables

check-tables:
	@mkdir -p $(TABLE_BUILD); bad=0; \
	for pair in $(TABLE_GENERATORS); do \
	  script=$${pair%%:*}; table=$${pair##*:}; out=$(TABLE_BUILD)/$$(basename $$table); \
	  rm -f $$out; \
	  if [ ! -f $$script ]; then echo "missing generator: $$script"; bad=1; \
	  elif ! $(PYTHON) $$script --out $$out; then echo "generator failed: $$script"; bad=1; \
	  elif ! cmp -s $$out $$table; then \
	    echo "not as generated: $$table"; diff $$table $$out | head -n 10 || true; bad=1; \
	  else echo "as generated: $$table"; fi; \
	done; \
	for entry in $(TABLE_FOLDER_GENERATORS); do \
	  script=$${entry%%:*}; tables=$${entry#*:}; tables=$${tables//,/ }; \
	  out=$(TABLE_BUILD)/$$(basename $$script .py); \
	  rm -rf $$out; mkdir -p $$out; \
	  if [ ! -f $$script ]; then echo "missing generator: $$script"; bad=1; continue; fi; \
	  if ! $(PYTHON) $$script --out $$out; then echo "generator failed: $$script"; bad=1; continue; fi; \
	  for table in $$tables; do \
	    written=$$out/$$(basename $$table); \
	    if [ ! -f $$written ]; then echo "not written by $$script: $$table"; bad=1; \
	    elif ! cmp -s $$written $$table; then \
	      echo "not as generated: $$table"; diff $$table $$written | head -n 10 || true; bad=1; \
	    else echo "as generated: $$table"; fi; \
	  done; \
	  for written in $$(find $$out -type f | sort); do \
	    name=$$(basename $$written); \
	    [[ " $$tables " == *"/$$name "* ]] || { echo "written by $$script but not listed: $$name"; bad=1; }; \
	  done; \
	done; \
	test $$bad -eq 0

# ELABORATION
elab: | $(LOGS)
	$(call elab_check,$(TOP),$(RTL_F),$(MACRO_MODELS)) 2>&1 | tee $(LOGS)/elab.log

# TESTS
include dv/model/model.mk
include dv/unit/arith/arith.mk
include dv/unit/givens/givens.mk
include dv/unit/gj/gj.mk
include dv/unit/wprod/wprod.mk
include dv/unit/sel/sel.mk

# Every unit testbench of test with its vectors
UNIT_BENCHES := $(ARITH_BUILD)/verilator/czf_arith_tb $(ARITH_VECTORS)/fadd.txt \
  $(GIVENS_BUILD)/verilator/czf_givens_tb $(GIVENS_VECTORS)/givens.txt \
  $(GJ_BUILD)/verilator/czf_gj_tb $(GJ_VECTORS)/gj.txt \
  $(WPROD_BUILD)/verilator/czf_wprod_tb $(WPROD_VECTORS)/wprod.txt \
  $(SEL_BUILD)/verilator/czf_sel_tb $(SEL_VECTORS)/sel.txt

include dv/tb/tb.mk
include dv/model/accuracy_rtl.mk
include dv/gate/gate.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/cov/coverage.mk

test: test-model test-arith test-givens test-gj test-wprod test-sel test-top test-top-sim \
  test-top-random test-top-random-sim accuracy

# Every Verilator testbench of test with its unit vectors, which the mutant runner reuses
benches: $(TB_BINARY) $(UNIT_BENCHES)

clean:
	rm -rf $(BUILD)

# CONTINUOUS INTEGRATION
# Run as make -jN ci. Every target below runs in a make of its own that shares the N job slots, so
# the targets overlap wherever slots are free, and each one prints its wall-clock minutes. The case
# folders, the testbenches and the unit vectors come first, because test, coverage and the mutant
# runs read the same cases and vectors, and the mutant runner's unmutated builds come from the
# compiler cache. With few slots the targets start in the order below, and the many short mutant
# rows come last, so that they fill the slots that the others leave. A target that fails is listed
# and ends as a success, so that the targets after it still run, and ci fails at the end if any
# target failed.
CI_TARGETS := lint elab cases benches formal test coverage mutants
CI_TIMES := $(LOGS)/times.txt
CI_FAILED := $(LOGS)/failed_targets.txt

CI_WRAPPERS := $(addprefix ci-,$(CI_TARGETS))

.PHONY: ci-start $(CI_WRAPPERS)

ci: $(CI_WRAPPERS)
	@test ! -s $(CI_FAILED) || { echo "failed targets: $$(cat $(CI_FAILED))"; exit 1; }

ci-start: | $(LOGS)
	rm -f $(CI_TIMES) $(CI_FAILED)

ci-test ci-coverage ci-mutants: ci-cases ci-benches

# Coverage takes the data of the top-level cases from the runs of test (dv/tb/tb.mk), so it starts
# after test, and the mutant rows take the slots that it would have held.
ci-coverage: ci-test

$(CI_WRAPPERS): ci-%: ci-start
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k $* || status=$$?; \
	minutes=$$(awk -v s=$$(( $$(date +%s) - start )) 'BEGIN { printf "%.1f", s / 60 }'); \
	echo "time $* $$minutes min$$( [ $$status -eq 0 ] || echo ', failed')" | tee -a $(CI_TIMES); \
	[ $$status -eq 0 ] || echo $* >> $(CI_FAILED)
