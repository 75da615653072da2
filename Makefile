# Nuthatch-NPU build entry points.
#   make lint   Verilator -Wall and slang on each configuration, Verible format check
#   make elab   Yosys (read_slang) elaboration checks on each configuration
#               (make elab-CONFIG: one of them)
#   make test   the self-checking test suite (dv/run_tests.py)
#   make formal SymbiYosys proofs of the FIFO, register-file, skid buffer, arbiter and CDC
#               cells and of the clock-gated register's two views
#   make coverage  the suite with Verilator line and branch coverage, report per unit
#   make mutants   the 30 planted one-line faults, each against the test named for it
#   make gls-reset, make gls-test  gate-level simulation of the synthesized smallcell
#   make test-coverage  make test with the smallcell builds (top level and unit
#               benches) as coverage builds, then the coverage report of those
#               tests checked against the 90% goal (the tests run once)
#   make mutants-ci     every mutant in use (or those of CI_MUTANTS), each killed now
#   make ci     lint, elab and test one after the other (.ci/run runs lint,
#               test-coverage, formal and mutants-ci side by side, then elab)

CONFIGS    ?= nh_npu_smallcell nh_npu_macrocell
FILELIST   := rtl/nh_npu.f
BUILD      ?= build
VERIBLE_FLAGS := lint/verible_format.flags
FORMAT_SRCS = $(shell find rtl dv/assertions dv/formal -name '*.v' -o -name '*.vh' -o -name '*.sv' | sort)
JOBS       ?= $(shell nproc)

include dv/formal/formal.mk
include syn/block.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk
include dv/gls/gls.mk

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-coverage model-test ci \
        clean

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for top in $(CONFIGS); do \
	  echo "verilator -Wall: $$top"; \
	  verilator --lint-only -Wall --top-module $$top lint/verilator_waivers.vlt \
	    -f $(FILELIST) || exit 1; \
	done

lint-slang:
	@for top in $(CONFIGS); do \
	  echo "slang: $$top"; \
	  slang --quiet --top $$top -f $(FILELIST) || exit 1; \
	done

# --verify with --inplace checks every file and rewrites none.
lint-format:
	@echo "verible format check"
	@verible-verilog-format --flagfile=$(VERIBLE_FLAGS) --verify --inplace $(FORMAT_SRCS)

elab:
	@for top in $(CONFIGS); do \
	  $(MAKE) --no-print-directory elab-$$top || exit 1; \
	done

# One configuration: make elab-nh_npu_smallcell (continuous integration runs
# each on its own).
elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "yosys elaboration: $*"
	@TOP=$* FILELIST=$(FILELIST) yosys -q -l $(BUILD)/elab/$*.log -c lint/elab.tcl

model-test:
	python3 -m pytest -q dv/model/test_model.py

test:
	python3 dv/run_tests.py --config all --jobs $(JOBS)

# Exit status of the runner: 1 for failed tests, plus 2 when the coverage
# cannot be measured, plus 4 when a total is below the goal.
test-coverage:
	python3 dv/run_tests.py --config all --jobs $(JOBS) --coverage-in smallcell \
	  --build-root $(BUILD)/ci

ci: lint elab test

clean:
	rm -rf $(BUILD)
