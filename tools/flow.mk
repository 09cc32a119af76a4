# Tool bindings: simulator, synthesis, router and equivalence checker

SIM        ?= poppy
SYN        ?= gatesyn
PNR        ?= laypnr
EQ         ?= eqcheck
VERILATOR  ?= verilator
SLANG      ?= slang

# Simulate: $(1) top, $(2) file lists and sources, $(3) C files, $(4) seed,
# $(5) module started from random two-state values, $(6) plusargs
SIM_RUN = $(SIM) sim --top $(1) $(2) $(3) --seed $(4) \
  $(if $(5),--two-state=random:$(4) --two-state-module $(5)) $(6)

# Elaborate and refuse latches, loops, undriven and multiply driven nets
ELAB_RUN = $(SYN) lint --top $(1) --rules chip --no-latches $(2)

# Lint with both open linters
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall --top-module $(1) $(2)
LINT_SLANG     = $(SLANG) --top $(1) $(2)

# Fail early when a bound tool is missing
.PHONY: tools-check
tools-check:
	@for t in $(SIM) $(SYN) $(VERILATOR) $(SLANG); do \
	  command -v $$t > /dev/null || { echo "missing tool: $$t"; exit 1; }; \
	  echo "found $$t: $$($$t --version 2>&1 | head -n 1)"; done
