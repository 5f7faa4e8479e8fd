# COVERAGE
# Every test is built with line and branch coverage and the cover modules of
# dv/coverage. make coverage runs the tests, merges the counts of those that
# passed and reports lines and branches by unit (check coverage) and the
# covergroup bins (check coverage-points).
# make coverage-report merges the results of an earlier make test.

COVERAGE_DIR     = $(BUILD)/coverage
COVERAGE_TARGET  = 90
COVERAGE_EXCLUDE = dv/coverage/exclusions.tsv

# Tests outside make test whose passing runs are merged too, for example the
# constellation tests of make link-extended:
#   make coverage-report COVERAGE_EXTRA="$(LINK_EXTENDED)"
COVERAGE_EXTRA  ?=

.PHONY: coverage coverage-report

coverage:
	@$(MAKE) --no-print-directory test || true
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@mkdir -p $(COVERAGE_DIR) $(CHECKS)
	@python3 dv/coverage/report.py --tests "$(TESTS)" --extra "$(COVERAGE_EXTRA)" --build $(TEST_BUILD) --list $(RTL_LIST) \
	  --exclude $(COVERAGE_EXCLUDE) --cover-files "$(COVER_FILES)" --out $(COVERAGE_DIR) --target $(COVERAGE_TARGET) \
	  --check $(CHECKS)/coverage --points-check $(CHECKS)/coverage-points
