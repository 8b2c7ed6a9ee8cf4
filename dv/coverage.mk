# ============================================================================
# coverage.mk : line and branch coverage of the CI set
# ============================================================================

COV_LIMIT   ?= 90

# Test name and data file of every run of the set
COV_TESTS   := $(foreach u,$(UNITS),unit_$(u):unit_$(u)) \
               $(foreach t,$(TOP_TESTS),$(foreach s,$(TOP_SEEDS),top$(COV_PORTS)/$(t):top$(COV_PORTS)_$(t)_$(s)))

.PHONY: coverage coverage-report

# The unit testbenches and the 8-port CI set, on the builds of make ci
coverage: | $(BUILD)
	@rm -f $(RESULTS)
	@rm -rf $(COV_DATA)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) test-units test-top$(COV_PORTS) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	dv/scripts/summary.sh $(RESULTS) || status=1; \
	exit $$status

# Every test of the set must leave a data file. The coverage build ends a
# failed test with $finish, which writes the file, so a test that fails by
# its listed check leaves one too. A unit below the limit, a cover point of
# the test plan never hit or a missing file is a FAIL line in the results.
# The functions listed in dv/coverage_exclude.txt are left out, each with
# its reason.
coverage-report: | $(BUILD)
	@mkdir -p $(COV_DATA)
	@status=0; \
	for pair in $(COV_TESTS); do \
	  name=$${pair%%:*}; file=$(COV_DATA)/$${pair#*:}.dat; \
	  test -s $$file || { echo "coverage: no data from $$name"; status=1; }; \
	done; \
	if [ $$status -ne 0 ]; then echo "FAIL coverage/data" >> $(RESULTS); fi; \
	python3 dv/scripts/coverage_summary.py --limit $(COV_LIMIT) --results $(RESULTS) \
	  --uncovered $(COV_DIR)/uncovered.txt $(wildcard $(COV_DATA)/*.dat) || status=1; \
	exit $$status

# One top-level test on the 8-port build, with its coverage data
cov-run-%: FORCE
	@$(MAKE) --no-print-directory test-top TOP_PORTS=$(COV_PORTS) TOP_TESTS=$*
