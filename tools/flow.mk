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

# IHP SG13G2 libraries for synthesis and the SRAM macro models
PDK_ROOT   ?= /opt/pdk
IHP_REF    := $(PDK_ROOT)/ihp-sg13g2/libs.ref
STD_LIB    := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF   := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
SRAM_DIR   := $(IHP_REF)/sg13g2_sram
SRAM_LIBS   = $(wildcard $(SRAM_DIR)/lib/RM_IHPSG13_*_slow_1p08V_125C.lib)
SRAM_MODELS = $(wildcard $(SRAM_DIR)/verilog/RM_IHPSG13_*.v)

# Elaborate with the macros as trusted models
ELAB_MACROS = -DHTH_SRAM_MACROS $(addprefix --ours ,$(SRAM_MODELS))

# Synthesize: $(1) top, $(2) file list, $(3) constraints, $(4) output folder
SYNTH_RUN = PDK_ROOT=$(PDK_ROOT) SYNTH_THREADS=$$(nproc) $(SYN) tools/synth.tcl $(1) $(2) $(3) $(4)

# Pass only with a worst slack that is present and not negative: $(1) log
SYNTH_CHECK = awk '/^worst slack/ { found = 1; print "synth: worst slack " $$3 " ns at 12.5 ns"; if ($$3 < 0) bad = 1 } \
  END { if (!found) print "synth: no worst slack in the log"; exit (!found || bad) }' $(1)
