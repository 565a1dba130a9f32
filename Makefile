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

.PHONY: all lint test elab model synth equiv formal clean

all: lint test elab

# the four builds are linted side by side
lint:
	$(MAKE) --no-print-directory -j4 $(addprefix lint-,$(BUILDS))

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
formal:
	$(MAKE) --no-print-directory -j3 -k $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_KNOWN))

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
