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

# Unit synthesis: make synth-unit UNIT=alp_alloc BUILD=large PARAMS=IS_FP=0
synth-unit:
	@mkdir -p $(OUT)/synth/$(UNIT)-$(BUILD)
	@$(GATESYN) tools/synth.tcl $(UNIT) rtl/alp_$(BUILD).f \
	    $(OUT)/synth/$(UNIT)-$(BUILD) syn/alp_unit.sdc $(PARAMS) \
	    > $(OUT)/synth/$(UNIT)-$(BUILD)/synth.log 2>&1 \
	    || { tail -30 $(OUT)/synth/$(UNIT)-$(BUILD)/synth.log; exit 1; }
	@grep '^SYNTH' $(OUT)/synth/$(UNIT)-$(BUILD)/synth.log
