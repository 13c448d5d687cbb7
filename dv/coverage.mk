# Coverage

# The target is the specification's figure for lines and for branches, in percent.
COVERAGE_TARGET := 90
COVERAGE_ROOT ?= $(BUILD_ROOT)/coverage
COVERAGE_EXCLUSIONS ?= lint/coverage_exclusions.txt
COVERAGE_POINTS ?= dv/cover_points.list
VERILATOR_COVERAGE ?= verilator_coverage

# Coverage builds of the tests
# The runner passes PLUSARGS on the command line, so only an override can add the data file to it.
ifeq ($(COVERAGE),1)
VERILATOR_OPTIONS += --coverage-line --coverage-user
override PLUSARGS += +verilator+coverage+file+$(BUILD_ROOT)/$(TEST_NAME)/coverage.dat
endif

.PHONY: coverage

# Run the test list with coverage, then merge and judge the data
coverage:
	@mkdir -p $(COVERAGE_ROOT)
	@rm -f $(COVERAGE_ROOT)/*/coverage.dat $(COVERAGE_ROOT)/test_results.tsv
	@COVERAGE=1 $(PYTHON) scripts/run_tests.py --sim verilator --jobs $(JOBS) \
	  --build-root $(COVERAGE_ROOT) $(if $(TESTS),--only $(TESTS)); \
	runner=$$?; \
	$(PYTHON) scripts/coverage.py --build-root $(COVERAGE_ROOT) --runner-exit $$runner \
	  --target $(COVERAGE_TARGET) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --cover-points $(COVERAGE_POINTS) --tool $(VERILATOR_COVERAGE)
