# Coverage of the shipped RTL and the test plan's cover points

COVERAGE_JOBS ?= $(JOBS)

.PHONY: coverage coverage-report

# One instrumented run of the whole suite gives both the test verdicts and the coverage data,
# so the report runs even when a test fails and the target fails if either part fails.
# With COVERAGE=1 the suite has just run instrumented in make test, and only the report is left.
# The report fails when any case of either build is missing from that run.
ifeq ($(COVERAGE),1)
coverage:
	python3 dv/cov/report.py
else
coverage:
	python3 dv/run_tests.py --coverage --builds "default minimal" -j $(COVERAGE_JOBS); \
	tests=$$?; \
	python3 dv/cov/report.py; \
	report=$$?; \
	test $$tests -eq 0 && test $$report -eq 0
endif

coverage-report:
	python3 dv/cov/report.py
