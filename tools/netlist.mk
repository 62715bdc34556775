# Netlist checks: equivalence with the RTL and gate-level simulation.
# Included by tools/tools.mk; the targets are in the top-level Makefile.

# Equivalence: tools/equiv writes the reference with gatesyn ref and runs
# eqcheck on it, in a real folder with the inputs one folder below.
EQUIV_BUDGET  ?= 3600
EQUIV_THREADS ?= 3
EQUIV_LIBS     = $(SYNTH_CELL_LIBS) $(foreach m,$(SYNTH_MACRO_CELLS),$(ASAP7_LIB_DIR)/$(m).lib)
EQUIV = $(PYTHON) tools/equiv $(foreach l,$(EQUIV_LIBS),--lib $(l)) \
  --budget $(EQUIV_BUDGET) --threads $(EQUIV_THREADS)

# Gate-level simulation: poppy from x with the kit's cell models and no
# specify blocks. The TT models serve, because only the function is used.
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_, AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v) $(GATE_CELL_DIR)/empty.v
GATE_THREADS  ?= 2
GATE_SIM = $(PYTHON) tools/gate_sim $(foreach c,$(GATE_CELLS),--cell $(c)) --threads $(GATE_THREADS)

# Proof of the full build: synthesis again with stages, then the proof of
# its netlist against the RTL.
define EQUIV_FULL
$(SYNTH) --out $(SYN_DIR)/full --stages $(SYN_DIR)/full/stages
$(EQUIV) -f $(RTL_F) --top $(TOP) --netlist $(SYN_DIR)/full/$(TOP).v --stages $(SYN_DIR)/full/stages \
  --work $(EQUIV_DIR)/full
endef

# Proof of one routed unit ($* in engine, lp, regmeas). ROUTED_UNIT=FOLDER
# names a copy that holds routed.v, synth.v, files.f and, where the RTL has
# moved on since, src/ with the RTL that was laid out; without it the results
# of make pnr are taken. That RTL is synthesized again with stages, as the
# layout's synthesis was, for hints, and the routed netlist is the candidate.
routed_netlist = $(if $(ROUTED_$(1)),$(ROUTED_$(1))/routed.v,$(call pnr_results,$(1))/6_final.v)
routed_synth   = $(if $(ROUTED_$(1)),$(ROUTED_$(1))/synth.v,$(PNR_DIR)/$(1)/synth/spt_pnr_$(1).v)
routed_files   = $(if $(ROUTED_$(1)),$(ROUTED_$(1))/files.f,$(PNR_DIR)/$(1)/files.f)
routed_src     = $(if $(ROUTED_$(1)),$(wildcard $(ROUTED_$(1))/src))
define EQUIV_ROUTED
@for f in $(call routed_netlist,$*) $(call routed_synth,$*) $(call routed_files,$*); do \
  [ -f $$f ] || { echo "ERROR: missing $$f (make pnr-$*, or ROUTED_$*=FOLDER)"; exit 1; }; done
@mkdir -p $(EQUIV_DIR)/$*
@sed '/^[[:space:]]*$$/d; $(if $(call routed_src,$*),s#^\([^-+]\)#$(call routed_src,$*)/\1#)' \
  $(call routed_files,$*) > $(EQUIV_DIR)/$*/files.f
@echo "equiv: $*: RTL of $(if $(call routed_src,$*),$(call routed_src,$*),the working tree)"
$(PYTHON) tools/synth --top spt_pnr_$* --sdc $(SYN_SDC) -f $(EQUIV_DIR)/$*/files.f --reset $(SYNTH_RESET) \
  $(foreach l,$(SYNTH_CELL_LIBS),--lib $(l)) $(foreach m,$(SYNTH_MACRO_CELLS),--macro-lib $(ASAP7_LIB_DIR)/$(m).lib) \
  $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') --threads $(EQUIV_THREADS) --paths $(SYNTH_PATHS) \
  --out $(EQUIV_DIR)/$*/synth --stages $(EQUIV_DIR)/$*/synth/stages
@cmp -s $(EQUIV_DIR)/$*/synth/spt_pnr_$*.v $(call routed_synth,$*) && \
  echo "equiv: $*: synthesis of that RTL gives the netlist that was laid out" || \
  echo "equiv: $*: NOTE: synthesis of that RTL differs from $(call routed_synth,$*), which was laid out"
$(EQUIV) -f $(EQUIV_DIR)/$*/files.f --top spt_pnr_$* --netlist $(call routed_netlist,$*) \
  --stages $(EQUIV_DIR)/$*/synth/stages --work $(EQUIV_DIR)/$*/proof --name routed_$*
endef

# Proof of one unit of the full-size build, synthesized alone under its layout
# wrapper with the parameters of that build: equiv-unit-engine-E (engine E,
# 0 to 7), equiv-unit-lp, equiv-unit-regmeas and equiv-unit-smp.
unit_name   = $(firstword $(subst -, ,$(1)))
unit_params = $(if $(word 2,$(subst -, ,$(1))),-GENGINE_INDEX=$(word 2,$(subst -, ,$(1))))
equiv-unit-%: check-files
	@mkdir -p $(EQUIV_DIR)/unit_$*
	@{ grep -v '^[[:space:]]*$$' $(RTL_F); echo syn/pnr/spt_pnr_$(call unit_name,$*).sv; } > $(EQUIV_DIR)/unit_$*/files.f
	$(PYTHON) tools/synth --top spt_pnr_$(call unit_name,$*) --sdc $(SYN_SDC) -f $(EQUIV_DIR)/unit_$*/files.f \
	  --reset $(SYNTH_RESET) $(foreach l,$(SYNTH_CELL_LIBS),--lib $(l)) \
	  $(foreach m,$(SYNTH_MACRO_CELLS),--macro-lib $(ASAP7_LIB_DIR)/$(m).lib) \
	  $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') --threads $(EQUIV_THREADS) --paths $(SYNTH_PATHS) \
	  --out $(EQUIV_DIR)/unit_$*/synth --stages $(EQUIV_DIR)/unit_$*/synth/stages $(call unit_params,$*)
	$(EQUIV) -f $(EQUIV_DIR)/unit_$*/files.f --top spt_pnr_$(call unit_name,$*) \
	  --netlist $(EQUIV_DIR)/unit_$*/synth/spt_pnr_$(call unit_name,$*).v --stages $(EQUIV_DIR)/unit_$*/synth/stages \
	  --work $(EQUIV_DIR)/unit_$*/proof --name unit_$* $(call unit_params,$*)
