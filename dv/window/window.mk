# Testbench of the sliding-window front end, alone and in front of the decoder

WINDOW_BUILDS ?= default lanes2 joined
WINDOW_BUILD_DIR ?= build/window

.PHONY: test-window window-faults

# COVERAGE=1 runs the cases once, from instrumented builds in build/cov/window, for make coverage
test-window:
	python3 dv/window/run_tests.py --builds "$(WINDOW_BUILDS)" -j $(JOBS) \
	  $(if $(filter 1,$(COVERAGE)),--coverage,--build-dir $(WINDOW_BUILD_DIR))

# Planted faults against the checkers' assertions, on scratch copies under /tmp (not in CI)
window-faults:
	python3 dv/window/plant_faults.py -j $(JOBS)
