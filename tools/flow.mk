# Team tool steps: synthesis read-through, unit synthesis, simulator build
GATESYN ?= gatesyn
POPPY ?= poppy

ELAB_RULES := --rules chip --no-latches --blackbox alp_clkgate

.PHONY: elab $(addprefix elab-,$(BUILDS))

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(OUT)/elab/$*
	@$(GATESYN) lint --top alp_top $(ELAB_RULES) --lists $(OUT)/elab/$*/ \
	    -f rtl/alp_$*.f > $(OUT)/elab/$*/lint.log 2>&1 \
	    || { tail -40 $(OUT)/elab/$*/lint.log; echo "FAIL elab-$*"; exit 1; }
	@echo "PASS elab-$*"

# SYNTHESIS AND TIMING
# A unit run is named by its module, with -int or -fp for the two instances of
# a class unit. A run passes when the worst setup slack is not negative, both
# with ideal clocks and by the estimate of the layout.
SYNTH_THREADS ?= 8
SYNTH_RUNS := alp_rename alp_ckpt alp_csr \
    $(foreach unit,alp_alloc alp_regfile alp_wbuf alp_rcache alp_rdarb,$(unit)-int $(unit)-fp)
synth_module = $(firstword $(subst -, ,$(1)))
synth_params = $(if $(findstring -int,$(1)),IS_FP=0,$(if $(findstring -fp,$(1)),IS_FP=1,))

SYNTH_INPUTS := $(wildcard rtl/core/*.v rtl/*/alp_cfg.vh rtl/alp_*.f)

.PHONY: synth synth-unit synth-units

# One unit: make synth-unit UNIT=alp_alloc BUILD=large PARAMS=IS_FP=0
synth-unit:
	@mkdir -p $(OUT)/synth/$(UNIT)-$(BUILD)
	@SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl $(UNIT) rtl/alp_$(BUILD).f \
	    $(OUT)/synth/$(UNIT)-$(BUILD) syn/alp_unit.sdc $(PARAMS) \
	    > $(OUT)/synth/$(UNIT)-$(BUILD)/synth.log 2>&1 \
	    || { tail -30 $(OUT)/synth/$(UNIT)-$(BUILD)/synth.log; exit 1; }
	@grep '^SYNTH' $(OUT)/synth/$(UNIT)-$(BUILD)/synth.log

# Every unit of both builds, then one table
$(OUT)/synth/units/%/summary.txt: $(SYNTH_INPUTS) \
    syn/alp_unit.sdc tools/synth.tcl
	@mkdir -p $(@D)
	@SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl \
	    $(call synth_module,$(basename $*)) rtl/alp_$(subst .,,$(suffix $*)).f $(@D) \
	    syn/alp_unit.sdc $(call synth_params,$(basename $*)) > $(@D)/synth.log 2>&1 \
	    || { tail -30 $(@D)/synth.log; echo "FAIL synth $*"; exit 1; }
	@echo "DONE synth $*"

SYNTH_UNIT_SUMMARIES := $(foreach build,$(BUILDS),\
    $(foreach run,$(SYNTH_RUNS),$(OUT)/synth/units/$(run).$(build)/summary.txt))

synth-units: $(SYNTH_UNIT_SUMMARIES)
	@tools/synth_table.sh $(OUT)/synth/units.txt $(SYNTH_UNIT_SUMMARIES)

# Top level of each build
$(OUT)/synth/top/%/summary.txt: $(SYNTH_INPUTS) \
    syn/alp_top.sdc tools/synth.tcl
	@mkdir -p $(@D)
	@SYNTH_THREADS=$(SYNTH_THREADS) $(GATESYN) tools/synth.tcl alp_top \
	    rtl/alp_$(subst .,,$(suffix $*)).f $(@D) \
	    syn/alp_top.sdc > $(@D)/synth.log 2>&1 \
	    || { tail -30 $(@D)/synth.log; echo "FAIL synth $*"; exit 1; }
	@echo "DONE synth $*"

synth: $(foreach build,$(BUILDS),$(OUT)/synth/top/alp_top.$(build)/summary.txt)
	@tools/synth_table.sh $(OUT)/synth/top.txt $^
