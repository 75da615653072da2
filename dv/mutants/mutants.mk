# Mutation testing: deliberate one-line RTL faults from dv/mutants/mutants.tsv,
# each applied to a copy of the design under build/mutants/<id>/ and run
# against its named test on the smallest configuration that has the line.
#   make mutants            run every mutant (two at a time), prove the
#                           equivalent survivors with eqy, and fail unless
#                           every mutant in use is killed, proved equivalent
#                           or waived (at most two waivers), 15 of them in
#                           control logic and 15 in datapath
#   make mutants-baseline   run every named test on an unmutated copy
# Include this file from the top-level Makefile, or run it on its own with
# make -f Makefile -f dv/mutants/mutants.mk mutants from the repository root.

MUTANTS_JOBS ?= 2

.PHONY: mutants mutants-baseline

mutants:
	python3 dv/mutants/run_mutants.py run --jobs $(MUTANTS_JOBS)

mutants-baseline:
	python3 dv/mutants/run_mutants.py baseline
