# alabama-prf build, lint and test entry points

BUILDS := large small
OUT ?= build
VERILATOR ?= verilator
SLANG ?= slang

include tools/flow.mk

.PHONY: all lint test coverage formal mutants clean $(addprefix lint-,$(BUILDS))

all: lint elab test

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
# Unit testbenches and top-level tests of both builds. Both run on coverage
# builds, so make coverage takes their counts.
test:
	dv/run_tests.sh $(OUT)/test test

# Line and branch coverage and the cover points of the test plan
coverage:
	TEST_DIR=$(OUT)/test dv/run_tests.sh $(OUT)/coverage coverage

# Formal proofs
formal:
	dv/run_tests.sh $(OUT)/formal formal

# Mutants, each against its test
mutants:
	dv/run_tests.sh $(OUT)/mutants mutants

# BORDERS
# Every net between units against the border rule and the split and hold
# times of syn/alp_unit.sdc, from the timing report of every unit port of
# each build (tools/flow.mk).
BORDER_REPORTS := $(foreach build,$(BUILDS),$(OUT)/borders/$(build)/ports.rpt)

.PHONY: pnr-borders

pnr-borders: $(BORDER_REPORTS)
	@syn/pnr_borders.py syn/alp_unit.sdc $(foreach build,$(BUILDS),$(build)=$(OUT)/borders/$(build)/ports.rpt) \
	    > $(OUT)/borders/borders.txt; status=$$?; grep -E '^(ERROR|PASS|FAIL)' $(OUT)/borders/borders.txt; \
	    exit $$status

clean:
	rm -rf $(OUT)
