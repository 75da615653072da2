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
#                           still applies, every named test passes on an
#                           unmutated copy, and the mutants of CI_MUTANTS
#                           (empty: every mutant in use) are each killed or
#                           proved equivalent in this run; the table is not
#                           written. CI_MUTANTS is 16 of the 30 (8 control, 8
#                           datapath), those whose builds the compiler cache
#                           serves; with all 30 the CI run took 62.7 minutes,
#                           past its 60 (doc/mutants.rst)
# Every build goes through ccache (build/mutants/ccache): an unmutated copy
# of each build fills the cache, and a mutant compiles only the files its
# line changes.
# Include this file from the top-level Makefile, or run it on its own with
# make -f Makefile -f dv/mutants/mutants.mk mutants from the repository root.

MUTANTS_JOBS ?= 2
CI_MUTANTS   ?= M05 M07 M08 M17 M18 M25 M26 M31 M01 M02 M03 M06 M10 M16 M22 M29

.PHONY: mutants mutants-baseline mutants-ci

mutants:
	python3 dv/mutants/run_mutants.py run --jobs $(MUTANTS_JOBS)

mutants-baseline:
	python3 dv/mutants/run_mutants.py baseline --jobs $(MUTANTS_JOBS)

mutants-ci:
	python3 dv/mutants/run_mutants.py ci $(CI_MUTANTS) --jobs $(MUTANTS_JOBS)
