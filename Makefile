# Heath-RTSA build

SHELL := /bin/bash
BUILD ?= build
TOP   := hth_rtsa
RTL_F := rtl/hth_rtsa.f

include tools/flow.mk
include tools/pnr.mk

TESTS :=
FOUR_STATE_TESTS :=
include $(sort $(wildcard dv/units/*/tests.mk))
include $(wildcard dv/tests/tests.mk)
include tools/signoff.mk

KNOWN_FAILURES := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2>/dev/null)

# Tests that run longest in either simulator, started first; the rest follow in
# the order of the test lists
LONG_TESTS := top_resv_mix3 sched_wrap top_resv_mix2 top_resv_mix4 top_adm_edges \
  top_resv_mix3_unaligned top_resv_mix1_unaligned top_resv_leftover top_resv_enable_credit \
  top_resv_mix1 top_resv_drr_held top_rate_8192_75 top_rate_8192_50 top_resv_drr_held_4096 \
  top_raw_8192 top_resv_mix0 top_resv_drr_shares top_mix_8192 top_resv_isolation \
  top_adm_commit_8192 top_resv_isolation_limit
RUN_ORDER  := $(foreach t,$(LONG_TESTS),$(filter $(t),$(TESTS))) $(filter-out $(LONG_TESTS),$(TESTS))

# Stage times: each job adds its stage, name, start, end and processor seconds to
# this file. The builtin times is written to a file, because in a pipe it would
# run in a subshell that has no children.
CI_TIMES  = $(BUILD)/ci/times.txt
ci_note   = mkdir -p $(BUILD)/ci && times > $(BUILD)/ci/cpu.$$$$ && \
  echo "$(1) $$start $$(date +%s) $$(awk 'function s(t) { split(t, p, "m"); return p[1] * 60 + p[2] } \
  NR == 2 { printf "%.0f", s($$1) + s($$2) }' $(BUILD)/ci/cpu.$$$$)" >> $(CI_TIMES); rm -f $(BUILD)/ci/cpu.$$$$
CI_JOBS  ?= $(shell nproc)

include dv/coverage/coverage.mk

FORMAL_PROOFS := $(shell dv/formal/run_formal.sh --list)

.PHONY: all ci ci-jobs ci-report ci-lint ci-elab ci-mutants lint elab synth pnr test test-report \
  coverage formal formal-report mutants clean $(addprefix test-,$(TESTS)) \
  $(addprefix formal-,$(FORMAL_PROOFS))

all: lint test elab

# Continuous integration: every job of every stage shares one pool of job slots,
# and the verdicts of the stages follow at the end. The test stage is the runs of
# the Verilator benches, which also give the coverage.
ci:
	@rm -rf $(BUILD)/ci $(BUILD)/test $(BUILD)/formal/*.result $(BUILD)/formal/*.time
	@$(MAKE) --no-print-directory cov-clean
	@mkdir -p $(BUILD)/ci $(BUILD)/test
	@echo "ci: $(words $(COV_TESTS)) tests on $(words $(COV_BENCHES)) Verilator benches," \
	  "$(words $(FOUR_STATE_TESTS)) in the simulator, $(words $(FORMAL_PROOFS)) proofs, $(CI_JOBS) jobs at a time"
	@start=$$(date +%s); $(MAKE) --no-print-directory -k -j$(CI_JOBS) ci-jobs; rc=$$?; \
	  echo "$$start $$(date +%s)" > $(BUILD)/ci/wall.txt; \
	  echo "ci: jobs ended after $$(( $$(date +%s) - start )) s, exit $$rc"; echo $$rc > $(BUILD)/ci/jobs.status
	@$(MAKE) --no-print-directory ci-report

# Make starts the jobs in this order: the block's bench, which then runs its own
# tests, the long proofs, the longest first, the mutant runner, which takes at most
# CI_MUTANT_JOBS slots so that it leaves slots for the runs, the other benches and
# the rest. Each bench job holds its slot until its last run ends, so a job listed
# after all the benches started only when most of them had ended, and the long
# proofs then ran last. The tests that check for unknown values run in the
# simulator, because Verilator is two-state.
CI_LONG_PROOFS := zoom_k1 zoom_k2 sched_bound_one sched_bound_two sched_bound_induct agen_n256 \
  seq_n64 persist_update queue_order dma_burst
CI_MUTANT_JOBS ?= 3
ci-jobs: $(firstword $(COV_BENCH_JOBS)) $(addprefix formal-,$(filter $(FORMAL_PROOFS),$(CI_LONG_PROOFS))) \
  ci-mutants $(wordlist 2,$(words $(COV_BENCH_JOBS)),$(COV_BENCH_JOBS)) $(addprefix formal-,$(FORMAL_PROOFS)) \
  $(addprefix test-,$(FOUR_STATE_TESTS)) ci-lint ci-elab

# Stages of one job: their output goes to a log and their exit status to a file
ci-lint ci-elab:
	@start=$$(date +%s); $(MAKE) --no-print-directory $(subst ci-,,$@) > $(BUILD)/ci/$(subst ci-,,$@).log 2>&1; \
	  echo $$? > $(BUILD)/ci/$(subst ci-,,$@).status; $(call ci_note,$(subst ci-,,$@) $(subst ci-,,$@))

# Each mutant row adds its own line to the stage times
ci-mutants:
	+@python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --times $(CI_TIMES) \
	  --jobs $(CI_MUTANT_JOBS) $(MUTANT_ARGS) 2>&1 | \
	  tee $(BUILD)/ci/mutants.log; echo $${PIPESTATUS[0]} > $(BUILD)/ci/mutants.status

# Print each stage's span, its job time and processor time summed with its share of
# the whole, then the verdicts, the tests last
ci-report:
	@status=$$(cat $(BUILD)/ci/jobs.status 2>/dev/null || echo 1); \
	echo "ci: each stage from its first job's start to its last job's end, and its jobs' time summed"; \
	awk 'FNR == NR { wall = $$2 - $$1; next } \
	  { s = $$1; if (!(s in first) || $$3 < first[s]) first[s] = $$3; if ($$4 > last[s]) last[s] = $$4; \
	    sum[s] += $$4 - $$3; cpu[s] += $$5; n[s]++; total += $$4 - $$3; cputotal += $$5 } \
	  END { printf "  %-8s %8s %10s %6s %10s %6s %5s\n", "stage", "span s", "job s", "share", "cpu s", "share", "jobs"; \
	    k = split("lint build test elab mutants formal", order, " "); \
	    for (s in first) if (index(" lint build test elab mutants formal ", " " s " ") == 0) order[++k] = s; \
	    for (i = 1; i <= k; i++) { s = order[i]; if (!(s in first)) continue; \
	      printf "  %-8s %8d %10d %5.1f%% %10d %5.1f%% %5d\n", s, last[s] - first[s], sum[s], \
	      100 * sum[s] / (total ? total : 1), cpu[s], 100 * cpu[s] / (cputotal ? cputotal : 1), n[s] }; \
	    printf "ci: wall time %d s, job time summed %d s, processor time summed %d s\n", wall, total, cputotal }' \
	  $(BUILD)/ci/wall.txt $(CI_TIMES) 2>/dev/null || echo "ci: no stage times"; \
	for stage in lint elab; do \
	  if [ "$$(cat $(BUILD)/ci/$$stage.status 2>/dev/null)" = 0 ]; then echo "ci: $$stage passed"; \
	  else echo "ci: $$stage FAILED, log $(BUILD)/ci/$$stage.log"; tail -n 20 $(BUILD)/ci/$$stage.log; status=1; fi; \
	done; \
	grep -E '^mutant M[0-9]+.*(SURVIVED|FAIL|no build)|^mutants: ' $(BUILD)/ci/mutants.log; \
	if [ "$$(cat $(BUILD)/ci/mutants.status 2>/dev/null)" = 0 ]; then echo "ci: mutants passed"; \
	else echo "ci: mutants FAILED, log $(BUILD)/ci/mutants.log"; status=1; fi; \
	$(MAKE) --no-print-directory formal-report || status=1; \
	$(MAKE) --no-print-directory cov-report || status=1; \
	$(MAKE) --no-print-directory test-report || status=1; \
	exit $$status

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
	grep '^RESULT ' $(BUILD)/test/$*.log || true; \
	$(call ci_note,test $*)

# All tests, the longest first, then the measured figures and the closing count
test:
	@rm -f $(BUILD)/test/*.result
	@$(MAKE) --no-print-directory -k -j$${JOBS:-$$(nproc)} $(addprefix test-,$(RUN_ORDER))
	@$(MAKE) --no-print-directory test-report

test-report:
	@pass=0; fail=0; known=0; unexpected=0; \
	for t in $(TESTS); do \
	  r=$$(cat $(BUILD)/test/$$t.result 2>/dev/null || echo fail); \
	  if [ "$$r" = pass ]; then pass=$$((pass+1)); else fail=$$((fail+1)); \
	    if echo " $(KNOWN_FAILURES) " | grep -q " $$t "; then known=$$((known+1)); \
	      echo "known failure: $$t"; \
	    else unexpected=$$((unexpected+1)); echo "unexpected failure: $$t"; fi; fi; \
	done; \
	echo "measured figures:"; cat $(BUILD)/test/*.log 2>/dev/null | grep '^RESULT ' | sort -u || echo "  none"; \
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

# Units of the layout, the longest first. The block is laid out unit by unit,
# because it is far past the size at which the requirements let a layout take
# it whole (README, Place and route).
PNR_UNITS := hth_zoom hth_fstore hth_persist hth_detect hth_engine hth_dma hth_sched \
  hth_regs hth_intake hth_window hth_trigger
PNR_JOBS  ?= 2
PNR_TOP   ?=

# Lay out every unit, or with PNR_TOP one unit or the whole block, and fail
# unless every layout passed
pnr:
	@rm -f $(foreach unit,$(or $(PNR_TOP),$(PNR_UNITS)),$(BUILD)/pnr/$(unit)/verdict)
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(or $(PNR_TOP),$(PNR_UNITS))); \
	  bad=0; for unit in $(or $(PNR_TOP),$(PNR_UNITS)); do \
	    verdict=$$(cat $(BUILD)/pnr/$$unit/verdict 2>/dev/null || echo "not finished"); \
	    echo "pnr: $$unit $$verdict"; test "$$verdict" = passed || bad=1; done; \
	  if [ $$bad -ne 0 ]; then echo "pnr: FAILED"; exit 1; fi; echo "pnr: passed"

# Synthesize one unit or the block, lay it out at both corners and check the
# figures of syn/pnr/report.py against the requirements. The flow runs without
# this make's -k and job slots, which its rules do not expect.
PNR_SDC = $(if $(filter $(TOP),$(1)),syn/hth_rtsa.sdc,syn/pnr/hth_unit.sdc)

$(addprefix pnr-,$(PNR_UNITS) $(TOP)): pnr-%:
	@mkdir -p $(BUILD)/pnr/$*/synth
	@echo "pnr: synthesizing $*"
	@$(call SYNTH_RUN,$*,$(RTL_F),$(call PNR_SDC,$*),$(BUILD)/pnr/$*/synth) \
	  > $(BUILD)/pnr/$*/synth/synth.log 2>&1 || { tail -n 30 $(BUILD)/pnr/$*/synth/synth.log; exit 1; }
	@echo "pnr: laying out $*, log $(BUILD)/pnr/$*/flow.log"
	@rm -rf $(BUILD)/pnr/$*/flow
	@MAKEFLAGS= $(call PNR_RUN,$(BUILD)/pnr/$*/flow,$(BUILD)/pnr/$*/synth/$*.v,DESIGN_NAME=$* finish) \
	  > $(BUILD)/pnr/$*/flow.log 2>&1 || { tail -n 30 $(BUILD)/pnr/$*/flow.log; exit 1; }
	@python3 syn/pnr/report.py $(BUILD)/pnr/$*/flow $* > $(BUILD)/pnr/$*/report.txt || \
	  { cat $(BUILD)/pnr/$*/report.txt; exit 1; }
	@cp $(BUILD)/pnr/$*/report.txt syn/pnr/report_$*.txt
	@cat syn/pnr/report_$*.txt
	@awk -F '  +' '/WNS|TNS/ && $$2 < 0 { bad = 1 } /violating endpoints|violations|Unrouted nets/ && $$2 != 0 { bad = 1 } \
	  END { exit bad }' syn/pnr/report_$*.txt || \
	  { echo "pnr: $* failed, with the figures above"; echo failed > $(BUILD)/pnr/$*/verdict; exit 1; }
	@echo passed > $(BUILD)/pnr/$*/verdict
	@echo "pnr: $* passed"

# Line and branch coverage of the RTL in Verilator, each bench built once
coverage:
	@$(MAKE) --no-print-directory cov-clean
	@$(MAKE) --no-print-directory -k -j$${JOBS:-$$(nproc)} cov-all; \
	  $(MAKE) --no-print-directory cov-report

# Formal proofs at reduced sizes
formal:
	@mkdir -p $(BUILD)/formal
	@FORMAL_OUT=$(BUILD)/formal dv/formal/run_formal.sh

# One proof, for make ci
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@start=$$(date +%s); FORMAL_OUT=$(BUILD)/formal dv/formal/run_formal.sh --only $*; rc=$$?; \
	  $(call ci_note,formal $*); exit $$rc

formal-report:
	@FORMAL_OUT=$(BUILD)/formal dv/formal/run_formal.sh --report

# The mutant rows, or some of them with MUTANT_ARGS="--only M04,M16"
mutants:
	+@python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants $(MUTANT_ARGS)

# Equivalence of the netlist with the RTL, outside CI (tools/README.rst)
eqcheck:
	@mkdir -p $(dir $(EQ_SUMMARY))
	@$(SIGNOFF_SYNTH)
	@$(EQ_RUN)

# Gate-level runs of the netlist, outside CI
gls:
	@$(SIGNOFF_SYNTH)
	@$(GLS_RUN)

.PHONY: eqcheck gls $(addprefix pnr-,$(PNR_UNITS) $(TOP))

clean:
	rm -rf $(BUILD)
