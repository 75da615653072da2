# Code coverage of the test suite with Verilator.
#   make coverage         runs the whole suite on both configurations with
#                         line and user coverage (dv/run_tests.py --coverage),
#                         then prints the line and branch coverage of each rtl/
#                         folder and in total against the 90% goal, and the
#                         cover points of dv/assertions hit and not hit. It
#                         fails only when the coverage cannot be measured
#                         (verilator_coverage missing, a passing test without
#                         data, a database that cannot be read), not on the
#                         figures or on a failing test: make test gates those.
#   make coverage-report  prints the report again from the data of the last
#                         run, without running the suite.
# Include this file from the top-level Makefile, or run it on its own with
# make -f dv/coverage/coverage.mk coverage from the repository root.

COVERAGE_BUILD ?= $(if $(BUILD),$(BUILD),build)/coverage
COVERAGE_JOBS  ?= $(if $(JOBS),$(JOBS),$(shell nproc))

.PHONY: coverage coverage-report

coverage:
	python3 dv/run_tests.py --config all --coverage --jobs $(COVERAGE_JOBS) \
	  --build-root $(COVERAGE_BUILD)

coverage-report:
	python3 dv/coverage/nh_coverage.py --build-root $(COVERAGE_BUILD)
