# Heath-RTSA build

SHELL := /bin/bash
BUILD ?= build
TOP   := hth_rtsa
RTL_F := rtl/hth_rtsa.f

include tools/flow.mk
include tools/pnr.mk

TESTS :=
include $(sort $(wildcard dv/units/*/tests.mk))
include $(wildcard dv/tests/tests.mk)
include tools/signoff.mk

KNOWN_FAILURES := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2>/dev/null)

# Run the proofs beside the coverage run, because the longest proof works on
# one core for most of the coverage run's length
ci: lint test elab mutants
	@$(MAKE) --no-print-directory -j2 coverage formal

.PHONY: all ci lint elab synth pnr test coverage formal mutants clean $(addprefix test-,$(TESTS))

all: lint test elab

# Lint every shipped file list
lint:
	@mkdir -p $(BUILD)/lint
	@echo "lint: $(RTL_F) with Verilator"
	@$(call LINT_VERILATOR,$(TOP),rtl/lint.vlt -f $(RTL_F)) 2>&1 | tee $(BUILD)/lint/verilator.log; \
	  test $${PIPESTATUS[0]} -eq 0
	@echo "lint: $(RTL_F) with slang"
	@$(call LINT_SLANG,$(TOP),-f $(RTL_F)) 2>&1 | tee $(BUILD)/lint/slang.log; \
	  test $${PIPESTATUS[0]} -eq 0
	@echo "lint: passed"

# Elaborate the whole design for synthesis
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP)"
	@$(call ELAB_RUN,$(TOP),$(ELAB_MACROS) -f $(RTL_F)) 2>&1 | tee $(BUILD)/elab/elab.log; \
	  test $${PIPESTATUS[0]} -eq 0
	@echo "elab: passed"

# One test: pass only with exit status 0 and the closing TEST PASSED line
$(addprefix test-,$(TESTS)): test-%:
	@mkdir -p $(BUILD)/test
	@echo "test $*: running"
	@start=$$(date +%s); \
	( $(call SIM_RUN,$($*_TOP),$($*_FILES),$($*_C),$(or $($*_SEED),1),$($*_DUT),$($*_ARGS)) ) \
	  > $(BUILD)/test/$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/test/$*.log && \
	   ! grep -q '^TEST FAILED' $(BUILD)/test/$*.log; then \
	  echo "test $*: PASS ($$(( $$(date +%s) - start )) s)"; echo pass > $(BUILD)/test/$*.result; \
	else \
	  echo "test $*: FAIL (exit $$rc, log $(BUILD)/test/$*.log)"; tail -n 20 $(BUILD)/test/$*.log; \
	  echo fail > $(BUILD)/test/$*.result; \
	fi; \
	grep '^RESULT ' $(BUILD)/test/$*.log || true

# All tests, then the measured figures and the closing count
test:
	@rm -f $(BUILD)/test/*.result
	@$(MAKE) --no-print-directory -k -j$${JOBS:-$$(nproc)} $(addprefix test-,$(TESTS))
	@pass=0; fail=0; known=0; unexpected=0; \
	for t in $(TESTS); do \
	  r=$$(cat $(BUILD)/test/$$t.result 2>/dev/null || echo fail); \
	  if [ "$$r" = pass ]; then pass=$$((pass+1)); else fail=$$((fail+1)); \
	    if echo " $(KNOWN_FAILURES) " | grep -q " $$t "; then known=$$((known+1)); \
	    else unexpected=$$((unexpected+1)); echo "unexpected failure: $$t"; fi; fi; \
	done; \
	echo "measured figures:"; cat $(BUILD)/test/*.log | grep '^RESULT ' | sort -u || echo "  none"; \
	echo "known failures (doc/known_issues.rst): $$known"; \
	echo "$$pass passed, $$fail failed"; \
	test $$unexpected -eq 0

# Synthesize the full-size design and report cells and timing
synth:
	@mkdir -p $(BUILD)/synth
	@echo "synth: $(TOP) at 80 MHz"
	@$(call SYNTH_RUN,$(TOP),$(RTL_F),syn/hth_rtsa.sdc,$(BUILD)/synth) \
	  2>&1 | tee $(BUILD)/synth/synth.log; test $${PIPESTATUS[0]} -eq 0
	@$(call SYNTH_CHECK,$(BUILD)/synth/synth.log)
	@echo "synth: passed"

# Synthesize, lay out at both corners and report the figures of the layout,
# of the block or with PNR_TOP of one unit alone
PNR_TOP ?= $(TOP)
PNR_OUT  = $(BUILD)/pnr/$(PNR_TOP)
PNR_SDC  = $(if $(filter $(TOP),$(PNR_TOP)),syn/hth_rtsa.sdc,syn/pnr/hth_unit.sdc)

pnr:
	@mkdir -p $(PNR_OUT)/synth
	@echo "pnr: synthesizing $(PNR_TOP)"
	@$(call SYNTH_RUN,$(PNR_TOP),$(RTL_F),$(PNR_SDC),$(PNR_OUT)/synth) \
	  2>&1 | tee $(PNR_OUT)/synth/synth.log; test $${PIPESTATUS[0]} -eq 0
	@echo "pnr: laying out $(PNR_TOP), log $(PNR_OUT)/flow.log"
	@rm -rf $(PNR_OUT)/flow
	@$(call PNR_RUN,$(PNR_OUT)/flow,$(PNR_OUT)/synth/$(PNR_TOP).v,DESIGN_NAME=$(PNR_TOP) finish) \
	  > $(PNR_OUT)/flow.log 2>&1 || { tail -n 30 $(PNR_OUT)/flow.log; exit 1; }
	@python3 syn/pnr/report.py $(PNR_OUT)/flow $(PNR_TOP) > $(PNR_OUT)/report.txt || \
	  { cat $(PNR_OUT)/report.txt; exit 1; }
	@cp $(PNR_OUT)/report.txt syn/pnr/report_$(PNR_TOP).txt
	@cat syn/pnr/report_$(PNR_TOP).txt
	@awk '/violating endpoints|DRC violations|Antenna violations/ { if ($$NF != 0) bad = 1 } \
	  END { exit bad }' syn/pnr/report_$(PNR_TOP).txt || \
	  { echo "pnr: failed, with the violations counted above"; exit 1; }
	@echo "pnr: passed"

# Line and branch coverage of the RTL in Verilator
coverage:
	@COV_BUILD=$(BUILD)/cov JOBS=$${JOBS:-$$(nproc)} dv/coverage/run_coverage.sh

# Formal proofs at reduced sizes
formal:
	@mkdir -p $(BUILD)/formal
	@FORMAL_OUT=$(BUILD)/formal dv/formal/run_formal.sh

mutants:
	@python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants

# Equivalence of the netlist with the RTL, outside CI (tools/README.rst)
eqcheck:
	@mkdir -p $(dir $(EQ_SUMMARY))
	@$(SIGNOFF_SYNTH)
	@$(EQ_RUN)

# Gate-level runs of the netlist, outside CI
gls:
	@$(SIGNOFF_SYNTH)
	@$(GLS_RUN)

.PHONY: eqcheck gls

clean:
	rm -rf $(BUILD)
