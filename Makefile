SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

# shipped builds: default and the low ends of every parameter range
BUILDS := default small two three
PARAMS_default :=
PARAMS_small := -GHT_DEPTH=64 -GRT_DEPTH=64 -GSF_ENTRIES=1024 -GSF_WAYS=4
PARAMS_two := -GNUM_SOCKETS=2 -GHT_DEPTH=96 -GRT_DEPTH=128 -GSF_ENTRIES=4096 -GSF_WAYS=8
PARAMS_three := -GNUM_SOCKETS=3 -GHT_DEPTH=320 -GRT_DEPTH=256 -GSF_ENTRIES=65536 -GSF_WAYS=16

RTL_F := rtl/acb_top.f

# casts that are no-ops at one parameter set are needed at another
SLANG_WAIVERS := -Wno-useless-cast
MODELS_F := rtl/models.f

.PHONY: all ci test-head-start lint test test-times test-ext elab model synth equiv formal clean

all: lint test elab

# CI runs in three makes. Lint and the proofs go first, side by side, because the four lint builds
# (up to 2.3 GB each) beside two default-size tests (4.7 GB each) would fill the memory. The tests
# follow with the elaboration check, which takes the slots that the test runner gives back once its
# queue is empty. The mutants come last, because their runner starts its own jobs outside make's
# slots. Every make runs even when an earlier one failed, and CI fails if any did.
# Line and branch coverage joins the tests by setting CI_COVERAGE to its target name. It then
# takes CI_COV_JOBS slots beside the test runner's, because one C++ job of a top-level coverage
# build takes up to 1.6 GB and eight of them beside two default-size tests would fill the memory.
CI_COVERAGE ?=
CI_COV_JOBS ?= 4
CI_STEPS := test elab $(CI_COVERAGE)

ci:
	@code=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) LINT_JOBS= FORMAL_JOBS= lint formal || code=1; \
	$(MAKE) --no-print-directory -k -j$(JOBS) CI_HEAD_START=1 COV_JOBS=$(CI_COV_JOBS) $(CI_STEPS) || code=1; \
	$(MAKE) --no-print-directory mutants || code=1; \
	exit $$code

# The other steps wait a few seconds, because make would otherwise hand them the free slots before
# the test runner has started. The coverage step is left out here, so that make refuses it while
# its target is missing rather than taking the wait for its rule.
ifdef CI_HEAD_START
$(filter-out test $(CI_COVERAGE),$(CI_STEPS)): | test-head-start
endif

test-head-start:
	sleep 10

# the four builds are linted side by side
LINT_JOBS ?= -j4

lint:
	$(MAKE) --no-print-directory $(LINT_JOBS) $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module acb_top $(PARAMS_$*) \
	  -f $(MODELS_F) -f $(RTL_F) rtl/lint_waivers.vlt
	slang --top acb_top $(PARAMS_$*) -f $(MODELS_F) -f $(RTL_F) -Wextra $(SLANG_WAIVERS) -Werror --quiet

# eqy runs of the waived mutants against the original RTL
EQUIV_MUTANTS := M05 M56

equiv: $(addprefix equiv-,$(EQUIV_MUTANTS))

equiv-%:
	python3 dv/mutants/equiv/equiv.py $* --work $(abspath $(BUILD))/equiv/$*

# k-induction of M56 on the original tracker with a shadow flag, kept beside its eqy run
equiv-m56-kind:
	dv/mutants/equiv/m56.sh $(abspath $(BUILD))/equiv/m56_kind kind

# SymbiYosys proofs at small sizes, three at a time
FORMAL_JOBS ?= -j3

formal:
	$(MAKE) --no-print-directory $(FORMAL_JOBS) -k $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_KNOWN))

include formal/formal.mk

include tools/flow.mk
include tools/synth.mk
include pnr/units.mk
include syn/gate/gate.mk
include tools/layout.mk
-include model/model.mk
-include dv/cov/coverage.mk

clean:
	rm -rf $(BUILD)
