# Layout bindings: the router runs the stock flow on the synthesized netlist

FLOW_HOME ?= /opt/orfs/flow
PNR_CORES ?= 6

# Lay out: $(1) work folder, $(2) synthesized netlist, $(3) flow targets
PNR_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
  PDK_ROOT=$(PDK_ROOT) \
  WORK_HOME=$(abspath $(1)) \
  SYNTH_NETLIST_FILES=$(abspath $(2)) \
  OPENROAD_EXE=$$(command -v $(PNR)) \
  NUM_CORES=$(PNR_CORES) \
  $(3)

# Fail early when the router or the flow is missing
.PHONY: pnr-tools-check
pnr-tools-check:
	@command -v $(PNR) > /dev/null || { echo "missing tool: $(PNR)"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "missing flow: $(FLOW_HOME)/Makefile"; exit 1; }
	@echo "found $(PNR): $$($(PNR) -version 2>&1 | head -n 1)"
