# Akagera-SLC build, lint and test

SHELL := /bin/bash
OUT := build
RTL_F := rtl/akg_slc.f
BUILDS := large small

PARAMS_large := WAYS=16 SETS=2048 MSHRS=32 WBUFS=16 PARTS=4
PARAMS_small := WAYS=8 SETS=1024 MSHRS=16 WBUFS=8 PARTS=2
PARAMS_formal := WAYS=8 SETS=4 MSHRS=4 WBUFS=2 PARTS=2

VERILATOR ?= verilator
SLANG ?= slang

# Verilator testbenches shared by test-verilator and coverage
export BENCH_DIR := $(OUT)/bench

include tools/tools.mk
-include model/model.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk

.PHONY: all lint test test-sim test-verilator soak elab clean

all: lint test elab

# Lint each shipped build with both front ends
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@echo "lint verilator $*"
	@$(VERILATOR) --lint-only -Wall -Irtl rtl/lint_waivers.vlt -f $(RTL_F) --top-module akg_slc \
	  $(foreach p,$(PARAMS_$*),-G$(p))

lint-slang-%:
	@echo "lint slang $*"
	@$(SLANG) -q -Irtl -f $(RTL_F) --top akg_slc $(foreach p,$(PARAMS_$*),-G $(p))

# Run unit and top-level tests on the simulator, then the Verilator build of the testbench
test: test-sim test-verilator

test-sim:
	@mkdir -p $(OUT)/test
	@cat dv/tests/tests_unit.txt dv/tests/tests.txt >$(OUT)/test/list.txt
	@$(TEST_RUNNER) $(OUT)/test/list.txt $(OUT)/test

test-verilator:
	@dv/run_verilator.sh dv/tests/tests_verilator.txt $(OUT)/verilator

# Run hostile_mix on many seeds of both builds on the simulator, outside CI
SOAK_SEEDS ?= 100
soak:
	@SOAK_SEEDS=$(SOAK_SEEDS) dv/soak.sh $(TEST_RUNNER) $(OUT)/soak

# Elaborate both builds with the synthesis front end
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "elab $*"
	@$(call ELAB_RUN,$(PARAMS_$*))

clean:
	rm -rf $(OUT)
