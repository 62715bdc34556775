# Layout command lines: each unit of PNR_UNITS is synthesized by gatesyn
# (tools/synth, as for make synth) with the top spt_pnr_UNIT of
# syn/pnr/spt_pnr_UNIT.sv, then placed and routed by laypnr under the stock
# OpenROAD-flow-scripts ($(FLOW_HOME), ASAP7) from syn/pnr/config.mk and
# $(SYN_SDC). See tools/README.rst and syn/README.rst.

LAYPNR      ?= laypnr
PNR_THREADS ?= 3
PNR_DIR      = $(BUILD)/pnr
PNR_CONFIG   = syn/pnr/config.mk

# The flow's folder of results for unit $(1)
pnr_flow    = $(abspath $(PNR_DIR)/$(1)/flow)
pnr_results = $(call pnr_flow,$(1))/results/asap7/spt_pnr_$(1)/base

# Synthesis of one unit: the RTL list plus its layout wrapper, at the slow corner
PNR_SYNTH = $(PYTHON) tools/synth --top spt_pnr_$(1) --sdc $(SYN_SDC) -f $(PNR_DIR)/$(1)/files.f \
  --reset $(SYNTH_RESET) $(foreach l,$(SYNTH_CELL_LIBS),--lib $(l)) \
  $(foreach m,$(SYNTH_MACRO_CELLS),--macro-lib $(ASAP7_LIB_DIR)/$(m).lib) \
  $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') \
  --threads $(PNR_THREADS) --paths $(SYNTH_PATHS) --out $(PNR_DIR)/$(1)/synth

# Place and route of one unit. laypnr runs every step (OPENROAD_EXE); the
# netlist and SDC are laid in as the flow's 1_2_yosys.v and 1_2_yosys.sdc, and
# -o on both keeps make from running Yosys over them. The flow's make runs
# serially (-j1), because under make -j it looks for 2_1_floorplan.sdc before
# the floorplan step has written it; units may still run side by side.
PNR_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=spt_pnr_$(1) \
  WORK_HOME=$(call pnr_flow,$(1)) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(1)/synth/spt_pnr_$(1).v) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) \
  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc finish

# pnr-UNIT: one unit from RTL to the routed netlist (a pattern rule, so not .PHONY)
pnr-%: check-files
	@command -v $(LAYPNR) >/dev/null || { echo "ERROR: $(LAYPNR) is not on PATH"; exit 1; }
	@[ -f $(FLOW_HOME)/Makefile ] || { echo "ERROR: no OpenROAD-flow-scripts at FLOW_HOME='$(FLOW_HOME)'"; exit 1; }
	@[ -f syn/pnr/spt_pnr_$*.sv ] || { echo "ERROR: missing layout wrapper syn/pnr/spt_pnr_$*.sv"; exit 1; }
	@echo "== pnr $*: synthesis"
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@{ grep -v '^[[:space:]]*$$' $(RTL_F); echo syn/pnr/spt_pnr_$*.sv; } > $(PNR_DIR)/$*/files.f
	@# Keep the sources as synthesized, for checks of the netlists against them
	@mkdir -p $(PNR_DIR)/$*/src
	cp --parents $$(cat $(PNR_DIR)/$*/files.f) $(call listed,$(MODELS_F)) $(PNR_DIR)/$*/src
	$(call PNR_SYNTH,$*)
	@echo "== pnr $*: place and route (log $(PNR_DIR)/$*/flow.log)"
	@mkdir -p $(call pnr_results,$*)
	cp $(PNR_DIR)/$*/synth/spt_pnr_$*.v $(call pnr_results,$*)/1_2_yosys.v
	cp $(SYN_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@start=$$(date +%s); \
	  $(call PNR_FLOW,$*) > $(PNR_DIR)/$*/flow.log 2>&1; status=$$?; \
	  echo "seconds $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$*/runtime.rpt; \
	  tail -n 5 $(PNR_DIR)/$*/flow.log; \
	  [ $$status = 0 ] || { echo "ERROR: the layout of $* stopped (status $$status), see $(PNR_DIR)/$*/flow.log"; exit 1; }
