# ============================================================================
# coverage.mk : line and branch coverage of top-level and unit tests
# ============================================================================

COV_PORTS   ?= 8
COV_TESTS   ?= $(TOP_TESTS)
COV_UNITS   ?= common rsq
COV_SEED    ?= 1
COV_LIMIT   ?= 90
COV_TIMEOUT ?= 2700
COV_DIR     := $(BUILD)/cov$(COV_PORTS)
COV_VFLAGS  := $(TOP_VFLAGS) --coverage-line --coverage-user \
               -DATQ_TB_PORTS=$(COV_PORTS) -DATQ_TB_COVERAGE
COV_UFLAGS  := $(VFLAGS) --coverage-line -DATQ_TB_PORTS=$(COV_PORTS)

.PHONY: coverage coverage-build coverage-runs coverage-units coverage-report

# Build, runs and report are started in order by one recipe, so that the
# runs share the job slots and a failed build stops before any run.
coverage: | $(BUILD)
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@rm -rf $(COV_DIR)/data $(COV_DIR)/results.txt
	@mkdir -p $(COV_DIR)/data
	@$(MAKE) --no-print-directory coverage-build
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) coverage-runs coverage-units || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-build: | $(BUILD)
	$(call model_build,$(COV_DIR),tb_top,$(COV_VFLAGS))
	@test -x $(COV_DIR)/sim || { echo "coverage: build failed, $(COV_DIR).build.log"; exit 1; }

coverage-runs: $(addprefix cov-run-,$(COV_TESTS))

# Each run is recorded under its top-level name, so that the known failures
# apply, and writes its own data file.
cov-run-%: FORCE
	@TEST_TIMEOUT=$(COV_TIMEOUT) dv/scripts/run_test.sh $(COV_DIR)/results.txt top$(COV_PORTS)/$* \
	  $(COV_DIR)/$*.log $(COV_DIR)/sim +verilator+rand+reset+2 +verilator+seed+$(COV_SEED) \
	  +test=$* +seed=$(COV_SEED) +verilator+coverage+file+$(COV_DIR)/data/$*.dat || true

# The unit benches add lines and branches of the blocks that the top level
# cannot reach, such as a double SECDED error. They are built without user
# cover points, because the points of the test plan are those at the ports,
# and at the port count of the top-level runs, because Verilator gives every
# iteration of an unrolled loop its own branch points.
coverage-units: $(addprefix cov-unit-,$(COV_UNITS))

cov-unit-%: FORCE | $(BUILD)
	$(call model_build,$(COV_DIR)/unit_$*,tb_$*,$(COV_UFLAGS) -f dv/unit/$*/files.f)
	@if [ -x $(COV_DIR)/unit_$*/sim ]; then \
	  TEST_TIMEOUT=$(COV_TIMEOUT) dv/scripts/run_test.sh $(COV_DIR)/results.txt unit_$* \
	    $(COV_DIR)/unit_$*.log $(COV_DIR)/unit_$*/sim $(RUNFLAGS) \
	    +verilator+coverage+file+$(COV_DIR)/data/unit_$*.dat || true; \
	else \
	  echo "FAIL unit_$* (coverage build)"; echo "FAIL unit_$*" >> $(COV_DIR)/results.txt; \
	fi

# Every test must leave a data file. The summary counts the RTL only, less
# the functions listed with their reasons in dv/coverage_exclude.txt.
coverage-report:
	@missing=0; \
	for t in $(COV_TESTS) $(addprefix unit_,$(COV_UNITS)); do \
	  test -s $(COV_DIR)/data/$$t.dat || { echo "coverage: no data from $$t"; missing=1; }; \
	done; \
	test $$missing -eq 0
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	@verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	@awk -f dv/coverage_exclude.awk dv/coverage_exclude.txt $(COV_DIR)/merged.info > $(COV_DIR)/kept.info
	@dv/scripts/coverage_summary.sh $(COV_DIR)/kept.info $(COV_DIR)/merged.dat $(COV_LIMIT)
	@dv/scripts/summary.sh $(COV_DIR)/results.txt
