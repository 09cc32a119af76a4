# Sign-off bindings: equivalence checker and gate-level simulation

SIGNOFF_REV    ?= HEAD
SIGNOFF_TOP    ?= hth_rtsa
SIGNOFF_SDC    ?= $(if $(filter hth_rtsa,$(SIGNOFF_TOP)),syn/hth_rtsa.sdc,syn/pnr/hth_unit.sdc)
SIGNOFF_COMMIT := $(shell git rev-parse --verify -q '$(SIGNOFF_REV)^{commit}')
SIGNOFF_KEY    := $(shell git rev-parse $(SIGNOFF_COMMIT):rtl $(SIGNOFF_COMMIT):dv $(SIGNOFF_COMMIT):syn \
  2> /dev/null | cat - <(echo $(SIGNOFF_TOP) $(SIGNOFF_SDC)) | sha1sum | cut -c1-12)
SIGNOFF_DIR    ?= $(BUILD)/signoff/$(SIGNOFF_KEY)
ROUTED_NETLIST ?=
GLS_NETLIST    ?= $(SIGNOFF_DIR)/synth/hth_rtsa.v
GLS_TESTS      ?= top_one_channel_8192 top_one_channel top_capture top_b2b_8192
GLS_RESET_SEEDS ?= 1 2 3
EQ_SUMMARY     := tools/results/eqcheck_summary$(if $(filter hth_rtsa,$(SIGNOFF_TOP)),,_$(SIGNOFF_TOP)).txt
GLS_SUMMARY    := tools/results/gls_summary.txt

# Export the revision and synthesize it with the stages kept
SIGNOFF_SYNTH = tools/signoff_synth.sh $(or $(SIGNOFF_COMMIT),$(SIGNOFF_REV)) $(SIGNOFF_DIR) $(SIGNOFF_TOP) \
  $(SIGNOFF_SDC)

# Prove the synthesized netlist, and the routed one when given
EQ_RUN = tools/eq_run.sh $(SIGNOFF_DIR) $(EQ_SUMMARY) $(ROUTED_NETLIST)

# Run the reset check and the chosen top-level tests on the netlist
GLS_RUN = GLS_C_FILES="$(TOP_TB_C)" tools/gls_run.sh $(SIGNOFF_DIR)/src $(GLS_NETLIST) $(SIGNOFF_DIR)/gls $(GLS_SUMMARY) \
  "$(GLS_RESET_SEEDS)" $(foreach t,$(GLS_TESTS),"$(t) $($(t)_SEED) $($(t)_ARGS)")

.PHONY: signoff-tools-check
signoff-tools-check:
	@for t in gatesyn eqcheck poppy; do \
	  command -v $$t > /dev/null || { echo "missing tool: $$t"; exit 1; }; \
	  echo "found $$t: $$($$t --version 2>&1 | head -n 1)"; done
