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

.PHONY: all lint lint-format test elab model benches clean FORCE

all: lint test elab

$(LOGS):
	mkdir -p $@

FORCE:

# LINT
# The block with the macro models standing in for the PDK's macros, then the simulation build with
# the bound checkers.
lint: | $(LOGS)
	$(VERILATOR_LINT) $(TOP) -f $(RTL_F) -f $(MODELS_F) 2>&1 | tee $(LOGS)/lint_verilator.log
	$(SLANG) --top $(TOP) -f $(RTL_F) -f $(MODELS_F) 2>&1 | tee $(LOGS)/lint_slang.log
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP) \
	  -f $(RTL_F) -f $(CHECK_F) -f $(MODELS_F) 2>&1 | tee $(LOGS)/lint_sim.log
	$(SLANG) --top $(TOP) -f $(RTL_F) -f $(CHECK_F) -f $(MODELS_F) 2>&1 | tee $(LOGS)/lint_sim_slang.log
	$(MAKE) --no-print-directory lint-format 2>&1 | tee $(LOGS)/lint_format.log

# Every RTL file must be as the formatter writes it, with its default settings.
lint-format:
	@bad=0; for file in $(FORMAT_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; bad=1; }; \
	done; \
	test $$bad -eq 0 && echo "$(words $(FORMAT_SOURCES)) files formatted"

# ELABORATION
elab: | $(LOGS)
	$(call elab_check,$(TOP),$(RTL_F),$(MACRO_MODELS)) 2>&1 | tee $(LOGS)/elab.log

# TESTS
include dv/model/model.mk
include dv/unit/arith/arith.mk
include dv/unit/givens/givens.mk
include dv/unit/gj/gj.mk
include dv/unit/wprod/wprod.mk
include dv/tb/tb.mk
include dv/model/accuracy_rtl.mk
include dv/gate/gate.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/cov/coverage.mk

test: test-model test-arith test-givens test-gj test-wprod test-top test-top-sim test-top-random \
  test-top-random-sim accuracy

# Every Verilator testbench of test with its unit vectors, which the mutant runner reuses
benches: $(TB_BINARY) $(ARITH_BUILD)/verilator/czf_arith_tb $(ARITH_VECTORS)/fadd.txt \
  $(GIVENS_BUILD)/verilator/czf_givens_tb $(GIVENS_VECTORS)/givens.txt \
  $(GJ_BUILD)/verilator/czf_gj_tb $(GJ_VECTORS)/gj.txt \
  $(WPROD_BUILD)/verilator/czf_wprod_tb $(WPROD_VECTORS)/wprod.txt

clean:
	rm -rf $(BUILD)
