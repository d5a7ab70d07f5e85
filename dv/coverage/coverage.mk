COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_MINIMUM := 90
COVERAGE_JOBS ?=

# with COVERAGE_DATA set, as make test sets it for every bench, the unit benches build through verilate.py,
# which adds line and branch coverage and gives each run its own data file in that folder
ifneq ($(COVERAGE_DATA),)
ifeq ($(findstring verilate.py,$(VERILATOR)),)
VERILATOR := $(PYTHON) dv/coverage/verilate.py --data $(abspath $(COVERAGE_DATA)) $(VERILATOR)
endif
endif

.PHONY: coverage coverage-report

# the report from the data of make test, after running any bench whose data is missing or out of date
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --list dv/tests.txt --known dv/known_failures.txt \
	  --build $(COVERAGE_BUILD) $(if $(COVERAGE_JOBS),--jobs $(COVERAGE_JOBS))
	@$(MAKE) --no-print-directory coverage-report

# the report alone, from the data there is
coverage-report:
	@$(PYTHON) dv/coverage/report.py --build $(COVERAGE_BUILD) --list dv/tests.txt \
	  --exclusions dv/coverage/exclusions.txt --known dv/known_failures.txt --minimum $(COVERAGE_MINIMUM)
