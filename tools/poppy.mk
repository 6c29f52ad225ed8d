# Testbench build on the team simulator, which takes Verilator options
# dv/run_top.sh passes the Verilator options and the C++ harness in HARNESS_ARGS.
POPPY ?= poppy
HARNESS_DIR ?= build/harness

.PHONY: harness
harness:
	@mkdir -p $(HARNESS_DIR)
	$(POPPY) verilate $(HARNESS_ARGS)
