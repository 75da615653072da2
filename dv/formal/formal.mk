# Formal proofs of the small control cells with SymbiYosys.
#   make formal   runs every task of every dv/formal/*.sby file, prints one
#                 line per task (status, mode, file:task) and fails unless
#                 every task ends in PASS. Prove tasks are k-induction proofs;
#                 cover tasks pass when every cover statement is reached.
# Include this file from the top-level Makefile, or run it on its own with
# make -f dv/formal/formal.mk formal from the repository root.

FORMAL_DIR   := dv/formal
FORMAL_BUILD ?= $(if $(BUILD),$(BUILD),build)/formal
FORMAL_SBY   := $(sort $(wildcard $(FORMAL_DIR)/*.sby))

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_BUILD)
	@fail=0; \
	for f in $(FORMAL_SBY); do \
	  name=$$(basename $$f .sby); \
	  for t in $$(sby --dumptasks $$f); do \
	    wd=$(abspath $(FORMAL_BUILD))/$${name}_$$t; \
	    rm -rf $$wd; \
	    (cd $(FORMAL_DIR) && sby -f -d $$wd $$name.sby $$t > /dev/null 2>&1); \
	    st=$$(cut -d' ' -f1 $$wd/status 2>/dev/null); \
	    mode=$$(sed -n 's/^mode \([a-z]*\).*/\1/p' $$wd/config.sby 2>/dev/null); \
	    printf '%-8s %-6s %s:%s\n' "$${st:-ERROR}" "$${mode:-?}" $$name $$t; \
	    [ "$$st" = PASS ] || fail=1; \
	  done; \
	done; \
	exit $$fail
