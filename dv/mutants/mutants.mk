# Mutation testing: deliberate one-line RTL faults from dv/mutants/mutants.tsv,
# each applied to a copy of the design under build/mutants/<id>/ and run
# against its named test on the smallest configuration that has the line.
#   make mutants            run every mutant (two at a time), prove the
#                           equivalent survivors with eqy, and fail unless
#                           every mutant in use is killed, proved equivalent
#                           or waived (at most two waivers), 15 of them in
#                           control logic and 15 in datapath
#   make mutants-baseline   run every named test on an unmutated copy
#   make mutants-ci         continuous integration's form: every mutant in use
#                           still applies, and the mutants of CI_MUTANTS (three
#                           control, three datapath, on the command processor
#                           and scratchpad unit benches) are each killed in
#                           this run; the table is not written
# Include this file from the top-level Makefile, or run it on its own with
# make -f Makefile -f dv/mutants/mutants.mk mutants from the repository root.

MUTANTS_JOBS ?= 2
CI_MUTANTS   ?= M17 M18 M25 M06 M16 M29

.PHONY: mutants mutants-baseline mutants-ci

mutants:
	python3 dv/mutants/run_mutants.py run --jobs $(MUTANTS_JOBS)

mutants-baseline:
	python3 dv/mutants/run_mutants.py baseline

mutants-ci:
	python3 dv/mutants/run_mutants.py ci $(CI_MUTANTS) --jobs $(MUTANTS_JOBS)
