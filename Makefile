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
# A structural read of each build, with the units kept as modules and the
# logic below them flattened, for the check of every net between units
# against the border rule and the split and hold times of syn/alp_unit.sdc.
# The picker's nested loops need more than the reader's default unroll limit.
YOSYS ?= yosys
BORDER_NETLISTS := $(foreach build,$(BUILDS),$(OUT)/borders/$(build).json)
BORDER_READ := read_slang --top alp_top --keep-hierarchy --unroll-limit=1000000 -f

.PHONY: pnr-borders

$(OUT)/borders/%.json: $(wildcard rtl/core/*.v rtl/*/alp_cfg.vh rtl/alp_*.f) syn/pnr_borders.ys
	@mkdir -p $(@D)
	@rm -f $@ $@.part
	@$(YOSYS) -q -l $(@D)/$*.log -p '$(BORDER_READ) rtl/alp_$*.f; script syn/pnr_borders.ys; write_json $@.part' \
	    > /dev/null 2>&1 || { tail -20 $(@D)/$*.log; echo "FAIL borders: read of the $* build"; exit 1; }
	@mv $@.part $@

pnr-borders: $(BORDER_NETLISTS)
	@syn/pnr_borders.py syn/alp_unit.sdc $(foreach build,$(BUILDS),$(build)=$(OUT)/borders/$(build).json) \
	    > $(OUT)/borders/borders.txt; status=$$?; grep -E '^(ERROR|PASS|FAIL)' $(OUT)/borders/borders.txt; \
	    exit $$status

clean:
	rm -rf $(OUT)
