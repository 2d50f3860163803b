SHELL := /bin/bash
BUILD ?= build
JOBS  ?= $(shell nproc)
export JOBS

# Compiler cache of the C++ builds, kept in the build folder. Paths below the
# repository are hashed relative to it, so the copies of the mutant runs share
# the entries of the test build.
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

RTL_F    := rtl/ia_llc.f
MACROS_F := rtl/macros/macros.f
INCDIRS  := -Irtl/common
TOP      := ia_llc_top

BUILDS          := full reduced trial
PARAMS_full     := SetsPerSlice=2048 PaWidth=40
PARAMS_reduced  := SetsPerSlice=256 PaWidth=37

# The layout's trial block (one slice placed) is linted and checked as a build
# of its own, with its own top and file list.
RTL_F_trial := rtl/ia_llc_pnr.f
TOP_trial   := ia_llc_pnr_top
build_rtl_f = $(or $(RTL_F_$(1)),$(RTL_F))
build_top   = $(or $(TOP_$(1)),$(TOP))
MACRO_FILES     := $(shell grep -v '^\s*$$' $(MACROS_F))

.PHONY: all ci lint test elab formal mutants mutant-proofs model coverage coverage-full coverage-select victim-partition host-seeds clean

all: lint elab formal mutants coverage test

# Every check of CI runs in one pool of JOBS make jobs, the coverage run first
# because its build and its runs form the longest chain, and the rest in the
# order given. The tests write their output to a file, which is printed when
# the pool is done, so that the test count closes the run. Each step prints a
# time line with its start, wall time and processor time.
CI_TARGETS := coverage lint elab formal test mutants

ci: | $(BUILD)
	@rm -f $(BUILD)/ci-test.out; status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target $(CI_TARGETS) \
	  TEST_OUT=$(abspath $(BUILD))/ci-test.out || status=1; \
	if [[ ! -s $(BUILD)/ci-test.out ]]; then \
	  echo "ci: make test left no output"; echo "0 passed, 1 failed"; exit 1; fi; \
	if command -v ccache >/dev/null; then \
	  ccache --print-stats | awk '$$1 ~ /_cache_hit$$/ { hit += $$2 } $$1 == "cache_miss" { miss = $$2 } \
	    END { printf "compiler cache: %d hits, %d misses\n", hit, miss }'; fi; \
	cat $(BUILD)/ci-test.out; \
	if [[ $$status -ne 0 ]]; then \
	  tail -1 $(BUILD)/ci-test.out | grep -qE '^[0-9]+ passed, [1-9][0-9]* failed$$' || \
	    echo "ci: a check other than the tests failed, see above"; \
	  exit 1; fi

# Time of one step, printed when it ends
TIMED = start=$$(date +%T); TIMEFORMAT="time: $@ from $$start, %0R s wall, %0U s user, %0S s system"; time

# LINT
lint: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint-verilator-%: | $(BUILD)
	@echo "lint (verilator), $* build"
	@$(TIMED) verilator --lint-only -Wall -Wno-fatal --error-limit 200 $(INCDIRS) rtl/lint/waivers.vlt \
	  -f $(call build_rtl_f,$*) -f $(MACROS_F) --top-module $(call build_top,$*) \
	  $(foreach p,$(PARAMS_$*),-G$(p)) >$(BUILD)/lint-verilator-$*.log 2>&1; \
	if grep -E '^%(Warning|Error)' $(BUILD)/lint-verilator-$*.log; then \
	  echo "lint (verilator): findings in the $* build"; exit 1; fi

lint-slang-%: | $(BUILD)
	@echo "lint (slang), $* build"
	@$(TIMED) slang --error-limit=200 $(INCDIRS) -f $(call build_rtl_f,$*) -f $(MACROS_F) --top $(call build_top,$*) \
	  $(foreach p,$(PARAMS_$*),-G $(p)) >$(BUILD)/lint-slang-$*.log 2>&1 || \
	  { cat $(BUILD)/lint-slang-$*.log; exit 1; }
	@if grep -E ' (warning|error): ' $(BUILD)/lint-slang-$*.log; then \
	  echo "lint (slang): findings in the $* build"; exit 1; fi

$(BUILD):
	@mkdir -p $(BUILD)

# ELABORATION CHECK
# Latches, loops, undriven and multiply driven nets are refused. The macro
# models are trusted files and stay black boxes, as in synthesis.
elab: $(foreach b,$(BUILDS),elab-$(b))

elab-%: | $(BUILD)
	@echo "elaboration check, $* build"
	@$(TIMED) $(ELAB_CHECK) --top $(call build_top,$*) $(INCDIRS) --empty-blackboxes \
	  $(foreach f,$(MACRO_FILES),--ours $(f) --blackbox $(basename $(notdir $(f)))) \
	  $(foreach p,$(PARAMS_$*),-G $(p)) -f $(call build_rtl_f,$*) >$(BUILD)/elab-$*.log 2>&1 || \
	  { cat $(BUILD)/elab-$*.log; exit 1; }
	@printf '  passed with %s warnings (see %s)\n' "$$(grep -c Warning $(BUILD)/elab-$*.log)" "$(BUILD)/elab-$*.log"

# TESTS
# TEST_OUT, when given, takes the output instead of the console, and the
# time line goes to the console.
test: | $(BUILD)
	@$(if $(TEST_OUT),$(TIMED)) SIM_RUN="$(SIM_RUN)" SIM_VERILATE="$(SIM_VERILATE)" SIM_RANDOM_START_FMT="$(SIM_RANDOM_START_FMT)" \
	  bash dv/run_tests.sh $(BUILD)/test $(if $(TEST_OUT),>$(TEST_OUT) 2>&1)

# FORMAL
# Property proofs of small units; each property also runs as concurrent SVA in the props suite line.
formal: | $(BUILD)
	@$(TIMED) bash dv/formal/run.sh $(BUILD)/formal

# MUTANTS
# Each mutant of the table runs against its catching test on a copy of the tree.
# A unit simulation ends at its first error, since one error kills the mutant.
mutants: | $(BUILD)
	@$(TIMED) SIM_RUN="$(SIM_RUN) $(SIM_FIRST_ERROR_STOP)" SIM_VERILATE="$(SIM_VERILATE)" SIM_RANDOM_START_FMT="$(SIM_RANDOM_START_FMT)" \
	  bash dv/mutants/run_all.sh $(BUILD)/mutants

# Equivalence proofs of the rows in proved.tsv (outside CI, up to 35 minutes each)
mutant-proofs: | $(BUILD)
	@bash dv/mutants/eqy/run.sh $(BUILD)/mutant-proofs $$(awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/proved.tsv)

# MODEL CHECK (outside CI)
# MODEL_RUNS keeps the default runs of the models it names (host, pipe, trk)
MODEL_RUNS ?=
model:
	@bash dv/model/run.sh -o $(BUILD)/model $(foreach m,$(MODEL_RUNS),-d $(m))

# VICTIM PARTITION TARGET (outside CI, full build)
victim-partition: | $(BUILD)
	@SIM_VERILATE="$(SIM_VERILATE)" BUILD_DIR=$(CURDIR)/$(BUILD)/victim TESTS=dv/top/tests_victim.list \
	  TEST_TIMEOUT=14400 bash dv/top/run.sh

# HOST SEED SWEEP (outside CI, reduced build)
# The random host tests over SEEDS seeds each (200 unless given) from one build, failures grouped by first error
# The sweep is built with the simulator. HOST_SEEDS_VERILATE=verilator builds it with plain Verilator
# instead, whose run of host_reset_mid seed 23 took a fifth of the simulator's processor time.
HOST_SEEDS_VERILATE ?= $(SIM_VERILATE)
host-seeds: | $(BUILD)
	@SIM_VERILATE="$(HOST_SEEDS_VERILATE)" JOBS=$(JOBS) BUILD_DIR=$(CURDIR)/$(BUILD)/host-seeds bash dv/top/host_seeds.sh

# COVERAGE
# Line and branch coverage of the reduced-build tests, checked against the targets and the test plan's cover points
coverage: | $(BUILD)
	@$(TIMED) bash dv/coverage.sh $(BUILD)/coverage

# The same with the full-build tests added (outside CI)
coverage-full: | $(BUILD)
	@COVERAGE_BUILDS="reduced full" bash dv/coverage.sh $(BUILD)/coverage-full

# The runs of make coverage chosen again from a coverage run of every reduced-build test (outside CI).
# COVERAGE_RUN=FOLDER chooses within the runs of an earlier coverage folder instead, such as a CI run's.
coverage-select: | $(BUILD)
	@if [[ -z "$(COVERAGE_RUN)" ]]; then \
	  COVERAGE_SELECT=none bash dv/coverage.sh $(BUILD)/coverage-all || echo "coverage-select: the run did not pass, choosing from its data"; fi; \
	python3 dv/coverage_select.py $(or $(COVERAGE_RUN),$(BUILD)/coverage-all) dv/coverage_tests.tsv > $(BUILD)/coverage_tests.tsv && \
	  mv $(BUILD)/coverage_tests.tsv dv/coverage_tests.tsv

clean:
	rm -rf $(BUILD)
