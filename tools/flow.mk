# simulator, synthesizer and equivalence checker steps

SIM_RUN := python3 tools/run_tests.py

test:
	$(SIM_RUN) --jobs $(JOBS) --suites ci,known --build $(BUILD)/test --cache $(BUILD)/sim_cache

# rewrites the time table that orders the runs, from one run of the CI suites
test-times:
	$(SIM_RUN) --jobs $(JOBS) --suites ci,known --build $(BUILD)/test --cache $(BUILD)/sim_cache --record-times

test-ext:
	$(SIM_RUN) --jobs $(JOBS) --suites ext --build $(BUILD)/test-ext --cache $(BUILD)/sim_cache

elab:
	@mkdir -p $(BUILD)/elab
	gatesyn lint --top acb_top --rules chip --no-latches --check-all \
	  --ours syn/macros_blackbox.v --empty-blackboxes -f $(RTL_F) -D SYNTHESIS \
	  --lists $(BUILD)/elab/ 2>&1 | tee $(BUILD)/elab/elab.log; \
	  test $${PIPESTATUS[0]} -eq 0
	@! grep -q 'SV-276' $(BUILD)/elab/elab.log || \
	  { echo "elab: a read can pass the end of its array (SV-276 above)" >&2; false; }

# mutants of the units whose own tests pass
MUTANT_UNITS := common,link,sf,odp,ht,snp,rt,seq,regs,qos,icb,cnt

mutants:
	python3 tools/run_mutants.py --jobs $(JOBS) --units $(MUTANT_UNITS) --build $(abspath $(BUILD))/mutants
