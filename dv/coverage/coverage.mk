COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_MINIMUM := 90
COVERAGE_JOBS ?= $(shell nproc)

.PHONY: coverage coverage-report

# every bench of dv/tests.txt with line and branch points, then the merged report
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --list dv/tests.txt --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS)
	@$(MAKE) --no-print-directory coverage-report

# the report alone, from the data of the last run
coverage-report:
	@$(PYTHON) dv/coverage/report.py --build $(COVERAGE_BUILD) --exclusions dv/coverage/exclusions.txt \
	  --known dv/known_failures.txt --minimum $(COVERAGE_MINIMUM)
