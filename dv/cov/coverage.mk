# line, branch and cover-point coverage under Verilator

COV_JOBS ?= $(JOBS)

.PHONY: coverage coverage-full

coverage:
	python3 dv/cov/coverage.py --build $(BUILD)/cov --jobs $(COV_JOBS)

# every top-level row of suite ci, the larger sizes included
coverage-full:
	python3 dv/cov/coverage.py --full --build $(BUILD)/cov_full --jobs $(COV_JOBS)
