`verilator_config
// Coverage exclusions of the coverage builds (dv/run_tests.py --coverage).
// Each rule is a coverage_off line naming the file and lines it takes out of
// the line and branch figures, under a comment that gives the reason (a
// block that cannot be reached in any shipped configuration, or a defensive
// arm that the design must never take). An excluded line has no coverage
// point, so it is neither covered nor missed.
//
// No exclusion is taken in this release: every point of rtl/ counts.
