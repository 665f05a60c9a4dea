# Coverage of the shipped RTL and the test plan's cover points

COVERAGE_JOBS ?= $(JOBS)

.PHONY: coverage coverage-report

# One instrumented run of the whole suite gives both the test verdicts and the coverage data,
# so the report runs even when a test fails and the target fails if either part fails.
coverage:
	python3 dv/run_tests.py --coverage --builds "default minimal" -j $(COVERAGE_JOBS); \
	tests=$$?; \
	python3 dv/cov/report.py; \
	report=$$?; \
	test $$tests -eq 0 && test $$report -eq 0

coverage-report:
	python3 dv/cov/report.py
