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
# a class unit. A run passes when the worst setup slack by the estimate of the
# layout is not negative. The slack with ideal clocks is printed beside it,
# and the table lists each negative one with its path.
SYNTH_THREADS ?= 8
SYNTH_RUNS := alp_rename alp_ckpt alp_csr alp_pwrmgr \
    $(foreach unit,alp_alloc alp_regfile alp_wbuf alp_rcache alp_rdarb,$(unit)-int $(unit)-fp)
synth_module = $(firstword $(subst -, ,$(1)))
synth_params = $(if $(findstring -int,$(1)),IS_FP=0,$(if $(findstring -fp,$(1)),IS_FP=1,))

SYNTH_INPUTS := $(wildcard rtl/core/*.v rtl/include/*.vh rtl/*/alp_cfg.vh rtl/alp_*.f)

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

# BORDER REPORTS
# Each build's top level is synthesized with the units kept, and
# syn/pnr_borders.tcl writes the worst path through every unit input that
# another unit drives. The border check of the Makefile reads the report.
$(OUT)/borders/%/ports.rpt: $(SYNTH_INPUTS) syn/alp_top.sdc tools/synth.tcl syn/pnr_borders.tcl
	@rm -rf $(@D) && mkdir -p $(@D)
	@SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_KEEP='$(PNR_UNIT_MODULES)' $(GATESYN) tools/synth.tcl alp_top \
	    rtl/alp_$*.f $(@D) syn/alp_top.sdc > $(@D)/synth.log 2>&1 \
	    || { tail -20 $(@D)/synth.log; echo "FAIL borders: synthesis of the $* build"; exit 1; }
	@LIB_FILES='$(PNR_LIBS)' BORDER_NETLIST=$(@D)/alp_top.v BORDER_SDC=syn/alp_top.sdc \
	    BORDER_REPORT=$@.part $(LAYPNR) -exit syn/pnr_borders.tcl > $(@D)/report.log 2>&1 \
	    || { tail -20 $(@D)/report.log; echo "FAIL borders: timing report of the $* build"; exit 1; }
	@mv $@.part $@

# PLACE AND ROUTE
# gatesyn, then laypnr under the stock OpenROAD-flow-scripts, then eqcheck of
# the routed netlist against the RTL. A run is named <top>-<build>, with -int
# or -fp for a class unit, e.g. alp_top-small or alp_alloc-int-large. make pnr
# runs them all, the small top level and then the units largest first, and
# PNR_RUN=<run> selects one. PNR_JOBS runs that many at a time (default 1).
LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
NUM_CORES ?= 2
PNR_UNITS := alp_csr alp_pwrmgr alp_rdarb-fp alp_wbuf-fp alp_wbuf-int alp_rdarb-int \
    alp_ckpt alp_alloc-fp alp_rcache-fp alp_alloc-int alp_rename alp_regfile-fp \
    alp_regfile-int alp_rcache-int
PNR_RUNS := $(foreach build,$(BUILDS),alp_top-$(build) $(addsuffix -$(build),$(PNR_UNITS)))
PNR_RUN_ALL = alp_top-small $(addsuffix -large,$(call pnr_reverse,$(PNR_UNITS)))
PNR_RUN ?= $(PNR_RUN_ALL)
PNR_JOBS ?= 1

# A top-level run keeps the units as modules with their own ports through
# synthesis and layout, so that each unit of the routed netlist is proved
# against its RTL alone, and the top level with the units as black boxes.
# The register files keep their bank arrays in the same way, in a top-level
# run and in their own.
PNR_UNIT_MODULES := alp_rename alp_ckpt alp_alloc alp_regfile alp_wbuf alp_rcache alp_rdarb \
    alp_pwrmgr alp_csr
PNR_KEEP_alp_regfile := alp_ram_2r2w
PNR_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,\
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

pnr_top = $(firstword $(subst -, ,$(1)))
pnr_build = $(lastword $(subst -, ,$(1)))
pnr_kind = $(if $(filter alp_top,$(call pnr_top,$(1))),top,unit)
pnr_params = $(if $(findstring -int-,$(1)),IS_FP=0,$(if $(findstring -fp-,$(1)),IS_FP=1,))
pnr_keep = $(if $(filter top,$(call pnr_kind,$(1))),$(PNR_UNIT_MODULES) $(PNR_KEEP_alp_regfile),$(PNR_KEEP_$(call pnr_top,$(1))))
pnr_dir = $(abspath $(OUT))/pnr/$(1)
pnr_reverse = $(if $(1),$(call pnr_reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))

.PHONY: pnr $(foreach step,pnr pnr-synth pnr-layout pnr-eq,$(addprefix $(step)-,$(PNR_RUNS)))

# Runs go one after the other by default to keep memory in bounds; with
# PNR_JOBS=n, n runs go at once in the order of PNR_RUN, each writing its
# output to $(OUT)/pnr/log/<run>.log, which is printed when the run ends. A
# failing border check or run does not stop the others, and the table fails
# on any of them. A call that lays out the small top level then runs the
# gate-level checks on its netlist (gatesim), and fails when they fail. The
# commit is taken when the call starts, and a call that leaves out runs of
# the full list says so beside it. The border reports and the folders of the
# listed runs are removed first, so that nothing is read from an earlier call.
pnr:
	@rm -rf $(OUT)/borders $(foreach run,$(PNR_RUN),$(call pnr_dir,$(run))) && mkdir -p $(OUT)/pnr
	@echo "$$(git rev-parse --short HEAD)$$(git status --porcelain -uno | grep -q . && echo ' with local changes')$(if \
	    $(filter-out $(PNR_RUN),$(PNR_RUN_ALL)), partial call of $(words $(PNR_RUN)) of $(words $(PNR_RUN_ALL)) runs)" > $(OUT)/pnr/commit.txt
	@$(MAKE) --no-print-directory pnr-borders || echo "FAIL pnr-borders"
	@rm -rf $(OUT)/pnr/log && mkdir -p $(OUT)/pnr/log
	@printf '%s\n' $(PNR_RUN) | xargs -P $(PNR_JOBS) -I{} sh -c \
	    '$(MAKE) --no-print-directory pnr-{} > $(OUT)/pnr/log/{}.log 2>&1 || echo "FAIL pnr-{}" >> $(OUT)/pnr/log/{}.log; cat $(OUT)/pnr/log/{}.log'
	@status=0; syn/pnr_table.py $(OUT)/pnr/table.txt "$$(cat $(OUT)/pnr/commit.txt)" \
	    $(OUT)/borders/borders.txt $(BUILDS) -- $(foreach run,$(PNR_RUN),$(call pnr_dir,$(run))) || status=1; \
	    $(if $(filter alp_top-small,$(PNR_RUN)),$(MAKE) --no-print-directory gatesim || { echo "FAIL gatesim"; status=1; };) \
	    exit $$status

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@$(MAKE) --no-print-directory pnr-synth-$*
	@$(MAKE) --no-print-directory pnr-layout-$*
	@$(MAKE) --no-print-directory pnr-eq-$*

$(addprefix pnr-synth-,$(PNR_RUNS)): pnr-synth-%:
	@rm -rf $(call pnr_dir,$*) && mkdir -p $(call pnr_dir,$*)/synth
	@echo "SYNTH $*"
	@SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_STAGES=$(call pnr_dir,$*)/synth/stages SYNTH_KEEP='$(call pnr_keep,$*)' \
	    $(GATESYN) tools/synth.tcl $(call pnr_top,$*) rtl/alp_$(call pnr_build,$*).f \
	    $(call pnr_dir,$*)/synth syn/alp_$(call pnr_kind,$*).sdc $(call pnr_params,$*) \
	    > $(call pnr_dir,$*)/synth/synth.log 2>&1 \
	    || { tail -30 $(call pnr_dir,$*)/synth/synth.log; exit 1; }
	@grep '^SYNTH' $(call pnr_dir,$*)/synth/synth.log

$(addprefix pnr-layout-,$(PNR_RUNS)): pnr-layout-%:
	@rm -rf $(call pnr_dir,$*)/flow $(call pnr_dir,$*)/eq && mkdir -p $(call pnr_dir,$*)/flow
	@echo "LAYOUT $*"
	@cd $(call pnr_dir,$*)/flow && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/pnr_$(call pnr_kind,$*).mk) WORK_HOME=$(call pnr_dir,$*)/flow \
	    OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(NUM_CORES) PNR_DESIGN=$(call pnr_top,$*) \
	    PNR_HIER=$(if $(call pnr_keep,$*),1,0) \
	    $(if $(call pnr_keep,$*),$(foreach step,SYNTH FLOORPLAN,\
	    PRE_$(step)_TCL=$(abspath tools/pnr_keep_modules.tcl))) \
	    PNR_NICKNAME=$(subst -,_,$*) PNR_NETLIST=$(call pnr_dir,$*)/synth/$(call pnr_top,$*).v \
	    > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	@cd $(call pnr_dir,$*)/flow && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/pnr_$(call pnr_kind,$*).mk) WORK_HOME=$(call pnr_dir,$*)/flow \
	    OPENROAD_EXE=$(LAYPNR) PNR_DESIGN=$(call pnr_top,$*) PNR_HIER=$(if $(call pnr_keep,$*),1,0) \
	    PNR_NICKNAME=$(subst -,_,$*) PNR_NETLIST=$(call pnr_dir,$*)/synth/$(call pnr_top,$*).v \
	    run RUN_SCRIPT=$(abspath syn/pnr_corners.tcl) > corners.log 2>&1 \
	    || { tail -30 corners.log; exit 1; }

# EQUIVALENCE OF THE ROUTED NETLIST
# tools/eq_proofs.py proves the run's top with its kept modules as black
# boxes, and each kept module of the netlist against its RTL, one eqcheck job
# each in eq/<module>. Every job has the wall budget EQ_BUDGET_S, and only
# exit 0 passes. The stage files of the run's synthesis are the hints.
EQ_BUDGET_S ?= 7200
# EQ_RESET names the reset of the claim from reset, held for EQ_RESET_CYCLES
# ticks as in the gate-level tests, and a module without those ports (the RAM
# wrapper) is proved from every power-up. The claim is from reset because
# synthesis removes or merges registers that are constant or equal from reset
# on (59 and 25 of the small build's rename unit), which a claim from every
# power-up cannot pair. EQ_RESET= proves every module from every power-up.
EQ_RESET ?= rst_n: 0
EQ_RESET_CYCLES ?= 8
# EQ_ONLY runs the named proofs alone, e.g. EQ_ONLY=alp_top. EQ_JOBS runs that
# many proofs of a run at once, each with NUM_CORES threads.
EQ_ONLY ?=
EQ_JOBS ?= 1
.PHONY: $(addprefix pnr-eq-,$(PNR_RUNS))
$(addprefix pnr-eq-,$(PNR_RUNS)): pnr-eq-%:
	@rm -rf $(call pnr_dir,$*)/eq
	@echo "EQUIVALENCE $*"
	@tools/eq_proofs.py --dir $(call pnr_dir,$*)/eq --top $(call pnr_top,$*) \
	    --filelist rtl/alp_$(call pnr_build,$*).f \
	    --netlist $(call pnr_dir,$*)/flow/results/asap7/$(subst -,_,$*)/base/6_final.v \
	    --libs $(PNR_LIBS) $(if $(call pnr_params,$*),--params $(call pnr_params,$*)) \
	    $(if $(call pnr_keep,$*),--keep $(call pnr_keep,$*)) --stages $(call pnr_dir,$*)/synth/stages \
	    --budget $(EQ_BUDGET_S) --threads $(NUM_CORES) --jobs $(EQ_JOBS) $(if $(EQ_ONLY),--only $(EQ_ONLY)) \
	    $(if $(EQ_RESET),--reset '$(EQ_RESET)' --reset-cycles $(EQ_RESET_CYCLES))

# GATE-LEVEL SIMULATION
# The small build's synthesized netlist from the layout run, with the
# platform's cell models. gatesim-test builds the C++ testbench against it
# with poppy verilate and runs one top-level test with data checked.
# gatesim-reset starts the netlist from X in poppy's four-state simulation
# and checks that every control output is known after reset, then runs the
# same bench with +no_reset, which must report unknown outputs.
# gatesim-faults plants each fault of GATE_FAULTS in its own copy of
# the netlist and runs its check, which must fail for the fault's reason.
GATE_NETLIST ?= $(call pnr_dir,alp_top-small)/synth/alp_top.v
GATE_TEST ?= rand_init_small
GATE_FAULTS ?= dv/gate/faults.tsv
CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(wildcard $(CELL_MODELS)/asap7sc7p5t_*_RVT_TT_*.v) $(CELL_MODELS)/empty.v

.PHONY: gatesim gatesim-test gatesim-reset gatesim-faults

gatesim: gatesim-reset gatesim-test gatesim-faults

gatesim-test:
	@test -f $(GATE_NETLIST) || { echo "FAIL gatesim-test: no netlist $(GATE_NETLIST), run make pnr-synth-alp_top-small"; exit 1; }
	@CELL_MODELS=$(CELL_MODELS) dv/gate/run_test.sh $(GATE_NETLIST) poppy $(OUT)/gate/test $(GATE_TEST)

gatesim-reset:
	@test -f $(GATE_NETLIST) || { echo "FAIL gatesim-reset: no netlist $(GATE_NETLIST), run make pnr-synth-alp_top-small"; exit 1; }
	@mkdir -p $(OUT)/gate/reset
	@$(POPPY) sim -nospecify --top alp_gate_reset_tb +incdir+rtl/small \
	    $(addprefix -v ,$(GATE_CELLS)) $(GATE_NETLIST) dv/gate/alp_gate_reset_tb.v \
	    > $(OUT)/gate/reset/sim.log 2>&1; status=$$?; grep -E '^(PASS|ERROR|FAIL)' $(OUT)/gate/reset/sim.log | tail -20; \
	    if [ $$status -eq 0 ] && grep -q '^PASS gate_reset_small' $(OUT)/gate/reset/sim.log; then \
	    echo "PASS gatesim-reset"; else echo "FAIL gatesim-reset"; exit 1; fi
	@$(POPPY) sim -nospecify --top alp_gate_reset_tb +incdir+rtl/small +no_reset \
	    $(addprefix -v ,$(GATE_CELLS)) $(GATE_NETLIST) dv/gate/alp_gate_reset_tb.v \
	    > $(OUT)/gate/reset/no_reset.log 2>&1; status=$$?; grep -E 'FAIL gate_reset_small' $(OUT)/gate/reset/no_reset.log; \
	    if [ $$status -ne 0 ] && grep -q 'FAIL gate_reset_small: [0-9]* of [0-9]* output checks unknown without reset' \
	    $(OUT)/gate/reset/no_reset.log; then echo "PASS gatesim-reset without reset reports unknown outputs"; \
	    else echo "FAIL gatesim-reset: the bench finds no unknown output without reset"; exit 1; fi

gatesim-faults:
	@test -f $(GATE_NETLIST) || { echo "FAIL gatesim-faults: no netlist $(GATE_NETLIST), run make pnr-synth-alp_top-small"; exit 1; }
	@ids=$$(awk -F'\t' '!/^#/ && NF {print $$1}' $(GATE_FAULTS)); missed=0; \
	    [ -n "$$ids" ] || { echo "FAIL gatesim-faults: no fault in $(GATE_FAULTS)"; exit 1; }; \
	    for id in $$ids; do \
	    check=$$(awk -F'\t' -v id=$$id '$$1 == id {print $$2}' $(GATE_FAULTS)); \
	    dir=$(OUT)/gate/faults/$$id; rm -rf $$dir; mkdir -p $$dir; \
	    if ! dv/gate/plant_fault.py $(GATE_FAULTS) $$id $(GATE_NETLIST) $(CELL_MODELS) $$dir/alp_top.v; then \
	    missed=$$((missed + 1)); continue; fi; \
	    if [ "$$check" = reset ]; then \
	    $(POPPY) sim -nospecify --top alp_gate_reset_tb +incdir+rtl/small \
	    $(addprefix -v ,$(GATE_CELLS)) $$dir/alp_top.v dv/gate/alp_gate_reset_tb.v > $$dir/sim.log 2>&1; status=$$?; \
	    first=$$(grep -m1 -o 'FAIL gate_reset_small: [0-9]* of [0-9]* output checks unknown$$' $$dir/sim.log); \
	    elif [ "$$check" = test ]; then \
	    CELL_MODELS=$(CELL_MODELS) dv/gate/run_test.sh $$dir/alp_top.v poppy $$dir $(GATE_TEST) > $$dir/run.log 2>&1; status=$$?; \
	    first=$$(grep -m1 '^ERROR' $$dir/$(GATE_TEST).log | grep 'operand [0-9]* of seq .* data [0-9a-f]*, model [0-9a-f]*$$'); \
	    else status=0; first=; echo "FAIL gatesim-faults $$id: no check named $$check"; fi; \
	    if [ $$status -ne 0 ] && [ -n "$$first" ]; then echo "PASS gatesim-faults $$id caught: $$first"; \
	    else echo "FAIL gatesim-faults $$id not caught by its check (exit $$status, $$dir)"; missed=$$((missed + 1)); fi; \
	    done; [ $$missed -eq 0 ]
