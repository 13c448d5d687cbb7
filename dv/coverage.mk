# Coverage

# The target is the specification's figure for lines and for branches, in percent.
COVERAGE_TARGET := 90
COVERAGE_ROOT ?= $(BUILD_ROOT)/coverage
COVERAGE_EXCLUSIONS ?= lint/coverage_exclusions.txt
COVERAGE_POINTS ?= dv/cover_points.list
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_REPORT = $(PYTHON) scripts/coverage.py --build-root $(COVERAGE_ROOT) --target $(COVERAGE_TARGET) \
	--exclusions $(COVERAGE_EXCLUSIONS) --cover-points $(COVERAGE_POINTS) --tool $(VERILATOR_COVERAGE)

# Coverage builds of the tests
# The runner passes PLUSARGS on the command line, so only an override can add the data file to it.
ifeq ($(COVERAGE),1)
VERILATOR_OPTIONS += --coverage-line --coverage-user lint/coverage.vlt
override PLUSARGS += +verilator+coverage+file+$(BUILD_ROOT)/$(TEST_NAME)/coverage.dat

# Unroll only loops of up to 8 passes. A branch in an unrolled loop stays a counted branch in every
# pass, where without coverage the loop folds into logic. At the default limit of 64 the top level's
# code took 9.6 MB and top_smoke ran at 4,400 cycles per CPU second, at 8 it took 7.7 MB and ran at
# 7,300, with the same points hit.
VERILATOR_OPTIONS += --unroll-count 8

# Keep each generated file of a harness a compile unit of its own. With -j 1 Verilator joins them
# into one, and with coverage that unit took the compiler longer than the runner's step limit.
ifeq ($(HARNESS),1)
VERILATOR_OPTIONS += --output-groups 0
endif
endif

.PHONY: coverage coverage-report

# Run the test list with coverage, then merge and judge the data
# COVERAGE_ADD=1 adds the data to the merge of earlier runs, so a list can be measured in parts.
# The builds are deleted once judged, because a build with coverage takes about 200 MB.
coverage:
	@mkdir -p $(COVERAGE_ROOT)
	@rm -f $(COVERAGE_ROOT)/*/coverage.dat $(COVERAGE_ROOT)/test_results.tsv
	@COVERAGE=1 $(PYTHON) scripts/run_tests.py --sim verilator --jobs $(JOBS) \
	  --build-root $(COVERAGE_ROOT) $(if $(TESTS),--only $(TESTS)); \
	runner=$$?; \
	$(COVERAGE_REPORT) --runner-exit $$runner --prune $(if $(COVERAGE_ADD),--add)

# Judge the data that a run of make test with COVERAGE=1 left, or the merged data again
# PRUNE=1 deletes the builds once the data is judged.
coverage-report:
	@$(COVERAGE_REPORT) $(if $(MERGED_ONLY),--merged-only) $(if $(PRUNE),--prune)
