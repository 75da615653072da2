`verilator_config
// Coverage builds (dv/run_tests.py): no line or branch points in the bound
// checkers of dv/assertions. The coverage report counts the line and branch
// points of rtl/ and the cover points (cover property, Verilator's user
// points) of dv/assertions only; this rule takes out the checkers' own line
// and branch counters, which the report never reads, and keeps their cover
// points, whose counts it does not change.
coverage_off -file "*dv/assertions/*"
