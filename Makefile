# alabama-prf build, lint and test entry points

BUILDS := large small
OUT ?= build
VERILATOR ?= verilator
SLANG ?= slang

include tools/flow.mk

.PHONY: all lint test formal coverage clean $(addprefix lint-,$(BUILDS))

all: lint test elab

# LINT
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(OUT)/lint/$*
	@$(VERILATOR) --lint-only -Wall --timing --top-module alp_top rtl/alp_lint.vlt \
	    -f rtl/alp_$*.f -f rtl/alp_sva.f \
	    > $(OUT)/lint/$*/verilator.log 2>&1 \
	    || { cat $(OUT)/lint/$*/verilator.log; echo "FAIL lint-verilator-$*"; exit 1; }
	@echo "PASS lint-verilator-$*"
	@$(SLANG) --top alp_top -f rtl/alp_$*.f -f rtl/alp_sva.f \
	    > $(OUT)/lint/$*/slang.log 2>&1 \
	    || { cat $(OUT)/lint/$*/slang.log; echo "FAIL lint-slang-$*"; exit 1; }
	@echo "PASS lint-slang-$*"

# TESTS
test:
	dv/run_tests.sh $(OUT)/test

# Formal proofs alone; make test also runs them
formal:
	dv/formal/run.sh $(OUT)/formal

# Line and branch coverage of the unit and top-level tests
coverage:
	dv/coverage/run.sh $(OUT)/coverage

clean:
	rm -rf $(OUT)
