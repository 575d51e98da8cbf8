# COVERAGE
# The test list runs once more on builds with line, branch and user coverage, in a
# build folder of its own, and the merged database is checked against the figures.
COV_BUILD     := $(BUILD)/cov
# Split the generated functions, since the sequencer unit otherwise compiles one of
# more than 12,000 lines and its build does not end in reasonable time.
COV_FLAGS     := --coverage-line --coverage-user --output-split-cfuncs 2000
COV_DATA      := $(COV_BUILD)/coverage.dat
COV_EXCLUDE   := dv/cover/exclusions.txt
COV_POINTS    := dv/cover/points.txt

ifeq ($(COVERAGE),1)
$(foreach t,$(TOP_TESTS),$(eval TEST_ARGS_$(t) += +verilator+coverage+file+$(abspath $(TB_DIR))/cov/$(t).dat))
endif

.PHONY: coverage coverage-report coverage-build

# Both the test run and the report must finish before the target gives its verdict.
coverage: programs
	rm -rf $(COV_BUILD)/tb/cov $(COV_BUILD)/unit/*/coverage.dat
	mkdir -p $(COV_BUILD)/tb/cov
	rc=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 BUILD=$(COV_BUILD) PROG_DIR=$(PROG_DIR) \
	  VL_SIM='$(VL_SIM) $(COV_FLAGS)' || rc=1; \
	$(MAKE) --no-print-directory coverage-report || rc=1; \
	exit $$rc

coverage-report:
	verilator_coverage --write $(COV_DATA) \
	  $(wildcard $(COV_BUILD)/tb/cov/*.dat) $(wildcard $(COV_BUILD)/unit/*/coverage.dat)
	$(PYTHON) dv/scripts/cov_report.py --data $(COV_DATA) --rtl $(RTL_F) \
	  --exclude $(COV_EXCLUDE) --points $(COV_POINTS) --min 90

coverage-build:
	$(MAKE) --no-print-directory tb $(addprefix build-unit-,$(UNITS)) COVERAGE=1 \
	  BUILD=$(COV_BUILD) PROG_DIR=$(PROG_DIR) VL_SIM='$(VL_SIM) $(COV_FLAGS)'
