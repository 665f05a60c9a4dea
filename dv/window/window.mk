# Testbench of the sliding-window front end, alone and in front of the decoder

WINDOW_BUILDS ?= default lanes2 joined
WINDOW_BUILD_DIR ?= build/window

.PHONY: test-window

test-window:
	python3 dv/window/run_tests.py --builds "$(WINDOW_BUILDS)" -j $(JOBS) --build-dir $(WINDOW_BUILD_DIR)
