# Iolite-FTL build

SHELL := bash

SIM ?= verilator
JOBS ?= $(shell nproc)
export JOBS
SEED ?= 1
TESTS ?=
BUILD_ROOT ?= build

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3

COMMON_LIST := rtl/common/common.f
TOP_LIST := rtl/iol_top.f
MODEL_LIST := dv/macro_models/macro_models.f
COMMON_BLOCKS := iol_crc32c_256 iol_fifo iol_ram_1r1w iol_ram_sp iol_ram_sp_mask iol_rr_arb \
	iol_rst_sync iol_skid iol_sync

# Shipped builds: top module, file list and parameters joined by commas
# The extra RAM and FIFO builds reach the macro tiling with several rows and padding, and an odd depth.
LINT_BUILDS := $(foreach block,$(COMMON_BLOCKS),$(block):$(COMMON_LIST):) \
	iol_ram_sp:$(COMMON_LIST):DEPTH=768,WIDTH=300 iol_ram_1r1w:$(COMMON_LIST):DEPTH=96,WIDTH=90 \
	iol_fifo:$(COMMON_LIST):DEPTH=5,WIDTH=3
ifneq ($(wildcard rtl/iol_top.v),)
LINT_BUILDS += iol_top:$(TOP_LIST):
ELAB_BUILDS := iol_top:$(TOP_LIST):
else
ELAB_BUILDS := $(LINT_BUILDS)
endif

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall -Irtl/include lint/verilator.vlt
SLANG_LINT := $(SLANG) -q --std 1364-2005 -Wextra -Wconversion -Irtl/include

# Testbench builds
# A build whose list holds C++ files brings its own main, so it is built as a harness.
BUILD_DIR = $(BUILD_ROOT)/$(TEST)
VERILATOR_OPTIONS := --timing --assert -Wno-fatal --timescale 1ns/1ps -Irtl/include \
	--x-assign unique --x-initial unique -j 1
VERILATOR_MAIN = $(if $(HARNESS),--cc --exe --build --build-jobs 3,--binary)

# Compile the generated code at -O1 instead of Verilator's default of -Os. It built the top level
# in 40 % less CPU time and ran it as fast or faster, and -O2 only made the build slower.
# Compile the simulator's runtime library at -O3, because the assertion control query that every
# assertion and cover makes each cycle is a call into it. The query took 14 % of a top-level run
# with coverage at -O2 and 7.5 % at -O3, and three runs took 2 to 9 % less CPU time.
VERILATOR_OPTIONS += -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O3
VERILATOR_SIM = $(VERILATOR) $(VERILATOR_MAIN) $(VERILATOR_OPTIONS)

# Share compiled simulator runtime objects between tests when ccache is present
CCACHE := $(shell command -v ccache)
ifneq ($(CCACHE),)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
VERILATOR_OPTIONS += -MAKEFLAGS OBJCACHE=$(CCACHE)
endif
SIM_PARAMS = $(addprefix -G,$(PARAMS))

include tools/tools.mk
include dv/coverage.mk
include formal/formal.mk

.PHONY: all lint elab test test-long test-times model synth pnr ci ci-step mutants sim-build sim-run

all: ci

# Lint every shipped build with both linters
lint:
	@passed=0; failed=0; \
	for build in $(LINT_BUILDS); do \
	  IFS=: read -r top list params <<< "$$build"; \
	  overrides=$${params:+-G$${params//,/ -G}}; \
	  echo "lint: verilator $$top $$overrides"; \
	  if $(VERILATOR_LINT) -f $$list -f $(MODEL_LIST) --top-module $$top $$overrides; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "FAIL verilator $$top"; fi; \
	  echo "lint: slang $$top $$overrides"; \
	  if $(SLANG_LINT) -f $$list -f $(MODEL_LIST) --top $$top $$overrides; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "FAIL slang $$top"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0

# Elaborate the design in synthesis and refuse latches, loops and bad nets
elab:
	@passed=0; failed=0; \
	for build in $(ELAB_BUILDS); do \
	  IFS=: read -r top list params <<< "$$build"; \
	  overrides=$${params:+-G$${params//,/ -G}}; \
	  echo "elab: $$top $$overrides"; \
	  if $(call ELAB_COMMAND,$$top,$$list) $$overrides; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "FAIL elab $$top"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0

# Run the test list, or the long acceptance runs outside CI
test:
	@$(PYTHON) scripts/run_tests.py --sim $(SIM) --jobs $(JOBS) --build-root $(BUILD_ROOT) \
	  $(if $(TESTS),--only $(TESTS))

test-long:
	@$(PYTHON) scripts/run_tests.py --sim $(SIM) --jobs $(JOBS) --build-root $(BUILD_ROOT) \
	  --list dv/tests_long.list --timeout 14400 $(if $(TESTS),--only $(TESTS))

# Update the CPU seconds of each run, which order the list, from the results of the last make test
test-times:
	@$(PYTHON) scripts/run_tests.py --build-root $(BUILD_ROOT) --write-times

# Build and run one test, called by the runner
sim-build: sim-build-$(SIM)
sim-run: sim-run-$(SIM)

sim-build-verilator:
	@mkdir -p $(BUILD_DIR)
	$(VERILATOR_SIM) -Mdir $(BUILD_DIR) --top-module $(TOP) $(SIM_PARAMS) $(SOURCES)

sim-run-verilator:
	$(BUILD_DIR)/V$(TOP) +verilator+seed+$(SEED) +verilator+rand+reset+2 $(PLUSARGS)

# Planted faults, applied to copies
mutants:
	@$(MUTANTS_NICE) $(PYTHON) scripts/mutants.py run -j $(JOBS)

model:
	@if [ -f model/run.sh ]; then bash model/run.sh; \
	else echo "model: model/run.sh is missing"; exit 1; fi


# Run one CI step, print its wall and CPU time and keep its counts
# The shell's times builtin gives the CPU time of the step's processes once they are reaped.
ci-step:
	@echo "== ci: $(STEP)"; start=$$(date +%s); \
	$(MAKE) --no-print-directory $(STEP) $(STEP_VARIABLES) 2>&1 | tee build/ci_$(STEP).log; \
	code=$${PIPESTATUS[0]}; seconds=$$(( $$(date +%s) - start )); times > build/ci_$(STEP).times; \
	cpu=$$(awk 'NR == 2 { for (i = 1; i <= 2; ++i) { split($$i, part, "m"); total += part[1] * 60 + part[2] } } \
	  END { printf "%.0f", total }' build/ci_$(STEP).times); \
	counts=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' build/ci_$(STEP).log | tail -n 1); \
	if [ -z "$$counts" ]; then echo "ci: $(STEP) printed no counts"; counts="0 passed, 1 failed"; fi; \
	step_passed=$${counts%% passed*}; step_failed=$${counts#*, }; step_failed=$${step_failed%% failed}; \
	if [ $$code -ne 0 ] && [ $$step_failed -eq 0 ]; then step_failed=1; fi; \
	echo "ci: $(STEP): $$step_passed passed, $$step_failed failed in $$seconds s, $$cpu CPU s" \
	  | tee build/ci_$(STEP).cpu; \
	echo "$$step_passed $$step_failed" > build/ci_$(STEP).counts

# Run the CI steps, the proofs and planted faults alongside the tests, and sum their counts
# The tests are built with coverage, so the coverage step only merges and judges their data.
# The proofs start with the tests, so that their few long processes fill the cores that the last
# long test runs leave idle. The planted faults run at a lower priority from the end of lint to
# the end of the run, so they take the cores that the tests and proofs leave idle.
CI_STEPS := lint test coverage-report formal elab mutants

ci:
	@mkdir -p build; rm -f $(foreach step,$(CI_STEPS),build/ci_$(step).counts build/ci_$(step).cpu); \
	$(MAKE) --no-print-directory ci-step STEP=lint; \
	$(MAKE) --no-print-directory ci-step STEP=mutants MUTANTS_NICE="nice -n 10" & \
	$(MAKE) --no-print-directory ci-step STEP=formal & \
	$(MAKE) --no-print-directory ci-step STEP=test STEP_VARIABLES=COVERAGE=1; \
	$(MAKE) --no-print-directory ci-step STEP=coverage-report STEP_VARIABLES="COVERAGE_ROOT=build PRUNE=1"; \
	$(MAKE) --no-print-directory ci-step STEP=elab; \
	wait; \
	passed=0; failed=0; cpu=0; \
	for step in $(CI_STEPS); do \
	  if [ -f build/ci_$$step.counts ]; then read step_passed step_failed < build/ci_$$step.counts; \
	  else echo "ci: $$step left no counts"; step_passed=0; step_failed=1; fi; \
	  passed=$$((passed + step_passed)); failed=$$((failed + step_failed)); \
	  step_cpu=$$(sed -n 's/.* s, \([0-9]*\) CPU s$$/\1/p' build/ci_$$step.cpu 2>/dev/null); \
	  cpu=$$((cpu + $${step_cpu:-0})); \
	done; \
	echo "ci: $$cpu CPU s in all steps with $(JOBS) jobs, at least $$((cpu / 120)) minutes on 2 cores"; \
	echo "$$passed passed, $$failed failed"; test $$failed -eq 0
