# Coverage targets

COV_OUT ?= $(BUILD)/cov
COV_SH  := COV_OUT=$(COV_OUT) dv/coverage/run_coverage.sh

cov_empty :=
cov_space := $(cov_empty) $(cov_empty)

# Start the benches with the most C++ first, then the rest in test order
COV_FIRST_TOPS := tb_regs_adm tb_top tb_regs tb_detect tb_trigger

# Tests with RTL in their file list, the longest runs first
COV_TESTS   := $(foreach t,$(RUN_ORDER),$(if $(findstring rtl/,$($(t)_FILES)),$(t)))
COV_SKIPPED := $(filter-out $(COV_TESTS),$(TESTS))

# Sources of a test's bench, with the cover points bound into every build of the block
cov_sources = $(strip $($(1)_FILES) $(if $(findstring rtl/hth_rtsa.f,$($(1)_FILES)),dv/coverage/hth_cov_points.sv))

# One word for a bench: top, sources and C files
cov_key = $(subst $(cov_space),^,$($(1)_TOP)|$(call cov_sources,$(1))|$(strip $($(1)_C)))

# Keep the first of equal words, in order
cov_uniq = $(if $(1),$(firstword $(1)) $(call cov_uniq,$(filter-out $(firstword $(1)),$(1))))

COV_TEST_KEYS := $(foreach t,$(COV_TESTS),$(call cov_key,$(t)))
COV_KEYS := $(call cov_uniq,$(foreach top,$(COV_FIRST_TOPS),$(filter $(top)|%,$(COV_TEST_KEYS))) \
  $(COV_TEST_KEYS))

# Name each bench after its top, with a number from the second bench of a top on
COV_BENCHES :=
define cov_name_bench
COV_NAME.$(1) := $(2)$(if $(filter $(2),$(COV_BENCHES)),__$(words $(filter $(2) $(2)__%,$(COV_BENCHES))))
COV_BENCHES += $$(COV_NAME.$(1))
COV_TOP.$$(COV_NAME.$(1)) := $(2)
COV_FILES.$$(COV_NAME.$(1)) := $(subst ^, ,$(word 2,$(subst |, ,$(1))))
COV_C.$$(COV_NAME.$(1)) := $(subst ^, ,$(word 3,$(subst |, ,$(1))))
endef
$(foreach k,$(COV_KEYS),$(eval $(call cov_name_bench,$(k),$(firstword $(subst |, ,$(k))))))
$(foreach t,$(COV_TESTS),$(eval COV_BENCH.$(t) := $(COV_NAME.$(call cov_key,$(t)))))

# Build a bench; its C++ compile takes its jobs from the calling make. The two
# largest benches compile with jobs of their own as well, because each is followed
# by long runs and would otherwise wait for slots behind the small benches.
COV_OWN_JOBS := 4
define cov_build_rule
cov-build-$(1):
	+@start=$$$$(date +%s); $(if $(filter $(1),$(wordlist 1,2,$(COV_BENCHES))),COV_BUILD_JOBS=$(COV_OWN_JOBS)) $(COV_SH) build $(1) $(COV_TOP.$(1)) '$(COV_FILES.$(1))' '$(COV_C.$(1))'; \
	  rc=$$$$?; $$(call ci_note,coverage-build $(1)); exit $$$$rc
endef
$(foreach b,$(COV_BENCHES),$(eval $(call cov_build_rule,$(b))))

# Run a test on its built bench; files that the test writes into the build folder go
# to the coverage folder instead, so that they do not meet the simulator's run of it
define cov_run_rule
cov-run-$(1):
	@start=$$$$(date +%s); $(COV_SH) run $(1) $(COV_BENCH.$(1)) $($(1)_TOP) $(or $($(1)_SEED),1) \
	  '$(subst $(BUILD)/,$(COV_OUT)/,$(strip $($(1)_ARGS)))'; rc=$$$$?; \
	  $$(call ci_note,coverage-run $(1)); exit $$$$rc
endef
$(foreach t,$(COV_TESTS),$(eval $(call cov_run_rule,$(t))))

COV_BUILDS := $(addprefix cov-build-,$(COV_BENCHES))
COV_RUNS   := $(addprefix cov-run-,$(COV_TESTS))

# Build a bench and then run its tests, the longest first, in one job of the calling
# make. A run listed as a job of its own would wait for its bench in make's next
# pass over the job list, which comes only after every job of the list has started.
$(foreach t,$(filter $(COV_TESTS),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(COV_TESTS)), \
  $(eval COV_RUNS_OF.$(COV_BENCH.$(t)) += cov-run-$(t)))
define cov_bench_rule
cov-bench-$(1):
	+@$$(MAKE) --no-print-directory cov-build-$(1) && $$(MAKE) --no-print-directory -k $(COV_RUNS_OF.$(1))
endef
$(foreach b,$(COV_BENCHES),$(eval $(call cov_bench_rule,$(b))))
COV_BENCH_JOBS := $(addprefix cov-bench-,$(COV_BENCHES))

.PHONY: cov-clean cov-builds cov-all cov-report $(COV_BUILDS) $(COV_RUNS) $(COV_BENCH_JOBS)

cov-clean:
	@rm -rf $(COV_OUT)/dat $(COV_OUT)/run $(COV_OUT)/annotated $(COV_OUT)/test
	@mkdir -p $(COV_OUT)/dat $(COV_OUT)/run $(COV_OUT)/test

cov-builds: $(COV_BUILDS)

# Every bench with its runs, the large benches first
cov-all: $(COV_BENCH_JOBS)

# Judge every run, merge the data and report the figures
cov-report:
	@$(COV_SH) report '$(COV_TESTS)' '$(COV_SKIPPED)'
