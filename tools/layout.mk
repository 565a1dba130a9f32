# layout by the router under the stock flow, and equivalence of the routed netlists

FLOW_HOME ?= /opt/orfs/flow
PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := $(abspath pnr/config.mk)
PNR_ROUTER = $(shell command -v laypnr)
PNR_CORES ?= $(JOBS)
PNR_SOURCES := $(filter rtl/%,$(shell cat $(RTL_F))) syn/macros_blackbox.v $(PNR_SYNTH_SDC) pnr/units.mk

PNR_LIBS := $(SYNTH_LIBS)
PNR_BLACKBOXES := fakeram7_2048x39 fakeregfile_128x64

pnr_comma := ,
pnr_space := $(subst x,,x x)

.PHONY: pnr lec $(addprefix pnr-,$(PNR_UNITS)) $(addprefix lec-,$(PNR_UNITS))

# one layout at a time, each followed by the equivalence of its routed netlist; every unit is
# run and the target fails if any layout or equivalence failed
pnr:
	@mkdir -p $(PNR_DIR); rm -f $(PNR_DIR)/summary.tsv; failed=; \
	for unit in $(PNR_UNITS); do \
	  if $(MAKE) --no-print-directory pnr-$$unit BUILD=$(BUILD); then \
	    $(MAKE) --no-print-directory lec-$$unit BUILD=$(BUILD) || failed="$$failed $$unit(equivalence)"; \
	  else \
	    failed="$$failed $$unit"; \
	  fi; \
	done; \
	printf 'unit\tWC setup\tWC hold\tBC setup\tBC hold\tDRC\tcell area\tcore area\tutil\tresult\n'; \
	cat $(PNR_DIR)/summary.tsv 2>/dev/null; \
	test -z "$$failed" || { echo "pnr: failed:$$failed" >&2; false; }

lec:
	@failed=; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory lec-$$unit BUILD=$(BUILD) || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "lec: failed:$$failed" >&2; false; }

.PRECIOUS: $(PNR_DIR)/%/synth/done

# a unit is synthesized again only when its RTL changes
$(PNR_DIR)/%/synth/done: $(PNR_SOURCES)
	rm -rf $(PNR_DIR)/$*/synth
	$(call synth_run,$(PNR_DIR)/$*/synth,$(PNR_PARAMS_$*),$(PNR_TOP_$*),$(PNR_DIR)/$*/synth/stages,,$(PNR_SYNTH_SDC))
	touch $@

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_DIR)/%/synth/done
	rm -rf $(addprefix $(PNR_DIR)/$*/,logs reports results objects flow.log lec)
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
	  DESIGN_NAME=$(PNR_TOP_$*) DESIGN_NICKNAME=$* \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v) \
	  CORE_UTILIZATION=$(PNR_UTILIZATION_$*) \
	  finish > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -20 $(PNR_DIR)/$*/flow.log; false; }
	python3 pnr/check_layout.py --unit $* --top $(PNR_TOP_$*) \
	  --reports $(PNR_DIR)/$*/reports/asap7/$*/base --logs $(PNR_DIR)/$*/logs/asap7/$*/base \
	  --results $(PNR_DIR)/$*/results/asap7/$*/base --summary $(PNR_DIR)/summary.tsv

# The checker refuses links and inputs in its own folder, so it runs in the real
# folder with every input one level below. An x of the reference is compared as
# it is unless LEC_GOLDEN_X=dont_care is given, which lets the netlist take any
# value there and is named in the verdict line. The findings' x lines are shown
# either way.
LEC_GOLDEN_X ?= free

$(addprefix lec-,$(PNR_UNITS)): lec-%:
	rm -rf $(PNR_DIR)/$*/lec
	mkdir -p $(PNR_DIR)/$*/lec/in
	cp $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/lec/in/routed.v
	cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/lec/in/stages
	gatesyn ref --top $(PNR_TOP_$*) $(addprefix -G ,$(PNR_PARAMS_$*)) \
	  $(addprefix --lib ,$(PNR_LIBS)) $(addprefix --blackbox ,$(PNR_BLACKBOXES)) \
	  --findings $(PNR_DIR)/$*/lec/in/ref.findings -o $(PNR_DIR)/$*/lec/in/ref.v \
	  -f $(RTL_F) syn/macros_blackbox.v > $(PNR_DIR)/$*/lec/ref.log 2>&1
	grep -E '^(x|undriven|full_case|parallel_case) ' $(PNR_DIR)/$*/lec/in/ref.findings || true
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP_$*)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP_$*)'"; \
	  echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma) ,$(strip $(PNR_LIBS)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(LEC_GOLDEN_X)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'check.log'"; \
	  echo "budget_wall_s: 1800"; } > $(PNR_DIR)/$*/lec/job.yaml
	cd $(realpath $(PNR_DIR))/$*/lec && eqcheck --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; tail -5 eqcheck.log; \
	  test $$status -eq 0 || { echo "lec-$*: the equivalence checker exited $$status" >&2; false; }

# gate-level simulation of one synthesized unit, from unknown state
# The cell models set a timescale and the RTL does not, so the simulator is given
# the models' own as the default.
GATE_DIR := $(BUILD)/gate
GATE_CELLS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_SOURCES := $(filter rtl/%,$(shell cat $(RTL_F))) syn/gate/wrap_netlist.py syn/gate/gate.mk
GATE_SIM = poppy sim -nospecify --timescale 1ns/10ps -f rtl/models.f -f $(GATE_DIR)/gate.f --seed $(GATE_SEED)

.PHONY: gate gate-test gate-reset gate-top-netlist gate-top-reset gate-top-test

gate: gate-test gate-reset

$(GATE_DIR)/gate.f: $(GATE_SOURCES)
	rm -rf $(GATE_DIR)
	$(call synth_run,$(GATE_DIR)/synth,$(GATE_PARAMS),$(GATE_TOP))
	python3 syn/gate/wrap_netlist.py --rtl $(GATE_RTL) --module $(GATE_TOP) \
	  --netlist $(GATE_DIR)/synth/$(GATE_TOP).v --out $(GATE_DIR)/wrap $(GATE_PARAMS)
	{ grep -v '^$(GATE_RTL)$$' $(RTL_F); \
	  echo $(abspath $(GATE_DIR))/wrap/$(GATE_TOP)_wrapper.sv; \
	  echo $(abspath $(GATE_DIR))/wrap/$(GATE_TOP)_netlist.v; \
	  for cell in $(GATE_CELLS); do echo $$cell; done; } > $@.part
	mv $@.part $@

gate-test: $(GATE_DIR)/gate.f
	$(GATE_SIM) -f $(GATE_TEST_LIST) --top $(GATE_TEST_TOP) > $(GATE_DIR)/test.log 2>&1; \
	  status=$$?; tail -3 $(GATE_DIR)/test.log; \
	  test $$status -eq 0 && grep -q '^PASS' $(GATE_DIR)/test.log

gate-reset: $(GATE_DIR)/gate.f
	$(GATE_SIM) $(GATE_RESET_TB) --top $(GATE_RESET_TOP) > $(GATE_DIR)/reset.log 2>&1; \
	  status=$$?; tail -3 $(GATE_DIR)/reset.log; \
	  test $$status -eq 0 && grep -q '^PASS' $(GATE_DIR)/reset.log

# The top misses the clock by the synthesis estimate at this build, and its netlist
# only serves the simulator here, so the slack check is left to the layout units.
gate-top-netlist: $(GATE_TOP_DIR)/synth/done

$(GATE_TOP_DIR)/synth/done: $(GATE_SOURCES) tools/synth.tcl tools/synth.mk
	rm -rf $(GATE_TOP_DIR)
	$(call synth_run,$(GATE_TOP_DIR)/synth,$(GATE_TOP_PARAMS),acb_top,,simulation)
	touch $@

$(GATE_TOP_DIR)/gate.f: $(GATE_TOP_DIR)/synth/done $(GATE_TOP_RESET_TB)
	rm -rf $(GATE_TOP_DIR)/wrap
	python3 syn/gate/wrap_netlist.py --rtl rtl/acb_top.sv --module acb_top \
	  --netlist $(GATE_TOP_DIR)/synth/acb_top.v --out $(GATE_TOP_DIR)/wrap $(GATE_TOP_PARAMS)
	{ grep -v '^rtl/acb_top.sv$$' $(RTL_F); \
	  echo $(abspath $(GATE_TOP_DIR))/wrap/acb_top_wrapper.sv; \
	  echo $(abspath $(GATE_TOP_DIR))/wrap/acb_top_netlist.v; \
	  for cell in $(GATE_CELLS); do echo $$cell; done; } > $@.part
	mv $@.part $@

gate-top-reset: $(GATE_TOP_DIR)/gate.f
	poppy sim -nospecify --timescale 1ns/10ps -f rtl/models.f -f $< --seed $(GATE_SEED) \
	  $(GATE_TOP_RESET_TB) --top tb_top_reset > $(GATE_TOP_DIR)/reset.log 2>&1; \
	  status=$$?; tail -3 $(GATE_TOP_DIR)/reset.log; \
	  test $$status -eq 0 && grep -q '^PASS' $(GATE_TOP_DIR)/reset.log

# both bridges of the two-socket testbench run from the one netlist
gate-top-test: $(GATE_TOP_DIR)/gate.f
	poppy sim -nospecify --timescale 1ns/10ps -f rtl/models.f -f $< --seed $(GATE_SEED) \
	  -f dv/tests/tb_top.f --top tb_top $(GATE_TOP_TEST_ARGS) > $(GATE_TOP_DIR)/test.log 2>&1; \
	  status=$$?; tail -3 $(GATE_TOP_DIR)/test.log; \
	  test $$status -eq 0 && grep -q '^PASS' $(GATE_TOP_DIR)/test.log
