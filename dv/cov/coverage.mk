# line, branch and cover-point coverage of the ci suite under Verilator

COV_JOBS ?= $(JOBS)

.PHONY: coverage

coverage:
	python3 dv/cov/coverage.py --build $(BUILD)/cov --jobs $(COV_JOBS)
