# Sampit-BB build entry points; `make help` lists them.
# Tool command lines live in tools/tools.mk. Run from the repository root.

TOP      := spt_top
RTL_F    := rtl/spt.f
CHK_F    := rtl/spt_chk.f
MODELS_F := rtl/spt_models.f
WAIVERS  := rtl/lint.vlt
TB_F     := dv/tb/tb_top.f
TB_TOP   := tb_top
BUILD    := build
PYTHON   ?= python3
NPROC    := $(shell nproc)

# Every RTL check runs two builds: as delivered, and with both options removed.
BUILDS        := default noopt
PARAMS_default :=
PARAMS_noopt   := -GVEVL_ENABLE=0 -GSECONDARY_ENABLE=0

include tools/tools.mk

# Paths named in file lists (option lines skipped)
listed = $(shell grep -hv '^[[:space:]]*[-+]' $(1) /dev/null)

.DEFAULT_GOAL := help
.PHONY: help lint elab test vbuild clean check-files check-tools \
        $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint    Verilator -Wall and slang on the RTL, both builds (waivers: $(WAIVERS))"
	@echo "make elab    synthesis lint of $(RTL_F), both builds: no latches, loops, undriven or multiply driven nets"
	@echo "make test    every test of dv/tests/tests.list; TEST_ARGS='-j N --timeout S NAME...'"
	@echo "make vbuild  Verilator build of the testbench $(TB_F) (top $(TB_TOP))"
	@echo "make formal  proofs of the dump FIFO, RAM wrapper, AXI4-Lite front end and arbiter (dv/formal)"
	@echo "make coverage  line and branch coverage of the RTL under Verilator (dv/cov)"
	@echo "make seeds   every test with random stimulus at N=$(N) seeds derived from its listed one (k = SEED_FIRST to N); TEST_ARGS as for test"
	@echo "make mutants deliberate one-line RTL faults run against their tests (dv/mutants)"
	@echo "make synth   synthesis of the full-size build at the slow corner (synth-small: one engine)"
	@echo "make synth-noopt  synthesis of the full-size build with both options removed"
	@echo "make equiv   proof that the full-size netlist equals the RTL (equiv-units: unit by unit; equiv-routed: the routed units)"
	@echo "make gate-test, gate-reset  the one-engine netlist in the simulator: $(GATE_TEST), and reset from unknown values"
	@echo "make pnr     synthesis, place and route of each unit of PNR_UNITS ($(PNR_UNITS)) at both corners, then the figures"
	@echo "make lint-acq, elab-acq, synth-acq  the acquisition engine ($(ACQ_TOP), $(ACQ_RTL_F)) alone"
	@echo "make clean   remove $(BUILD)/"
	@echo "Builds: default, and noopt ($(PARAMS_noopt)); lint-noopt etc. run one."

# Every file list and every file it names must exist, and $(RTL_F) must hold $(TOP).
check-files:
	@for l in $(RTL_F) $(CHK_F) $(MODELS_F); do \
	  [ -f $$l ] || { echo "ERROR: missing file list $$l"; exit 1; }; \
	  for f in $$(grep -v '^[[:space:]]*[-+]' $$l); do \
	    [ -f $$f ] || { echo "ERROR: missing file $$f (named in $$l)"; exit 1; }; \
	  done; \
	done
	@grep -qsE '^\s*module\s+$(TOP)\b' $(call listed,$(RTL_F)) /dev/null || \
	  { echo "ERROR: missing top: no file of $(RTL_F) declares module $(TOP) (rtl/$(TOP).sv not written or not listed)"; exit 1; }

lint: $(addprefix lint-,$(BUILDS)) lint-acq
$(addprefix lint-,$(BUILDS)): lint-%: check-files
	@echo "== lint ($*): verilator"
	$(VERILATOR_LINT) $(PARAMS_$*) $(WAIVERS) -f $(RTL_F) -f $(MODELS_F) -f $(CHK_F)
	@echo "== lint ($*): slang"
	$(SLANG_LINT) $(PARAMS_$*) -f $(RTL_F) -f $(MODELS_F) -f $(CHK_F)

elab: $(addprefix elab-,$(BUILDS)) elab-acq
$(addprefix elab-,$(BUILDS)): elab-%: check-files
	@echo "== elab ($*): synthesis lint"
	$(SYNTH_LINT) $(PARAMS_$*) $(call SYNTH_MACROS,$(call listed,$(MODELS_F))) -f $(RTL_F)

test:
	$(PYTHON) dv/run_tests.py --sim '$(SIM)' --logdir $(BUILD)/test $(TEST_ARGS)

# Seed sweep: random tests at N further seeds (CI runs the listed seeds only)
N ?= 10
SEED_FIRST ?= 1
.PHONY: seeds
seeds:
	$(PYTHON) dv/run_tests.py --sim '$(SIM)' --logdir $(BUILD)/seeds --seeds $(N) --seed-first $(SEED_FIRST) $(TEST_ARGS)

vbuild: check-files
	@[ -f $(TB_F) ] || { echo "ERROR: missing file $(TB_F) (top-level testbench list)"; exit 1; }
	@mkdir -p $(BUILD)/vbuild
	$(VBUILD) --top-module $(TB_TOP) -Mdir $(BUILD)/vbuild -f $(TB_F)

clean:
	rm -rf $(BUILD)

# Synthesis at the slow corner: the full-size build, and one engine for quick turns
SYN_SDC := syn/$(TOP).sdc
SYN_DIR := $(BUILD)/synth
.PHONY: synth synth-small
synth: check-files
	$(SYNTH) --out $(SYN_DIR)/full
synth-small: check-files
	$(SYNTH) --out $(SYN_DIR)/small -GNUM_ENGINES=1

# Netlist checks, outside CI: the build with both options removed, proofs of
# the netlists against the RTL, and the one-engine netlist in the simulator
# (tools/README.rst). The routed units are those of make pnr.
GATE_TEST       ?= top_bpsk1_track
EQUIV_UNITS     ?= engine lp regmeas
EQUIV_UNIT_LIST ?= $(addprefix engine-,0 1 2 3 4 5 6 7) lp regmeas smp
EQUIV_DIR       := $(BUILD)/equiv
.PHONY: synth-noopt equiv equiv-units equiv-routed gate-test gate-reset
synth-noopt: check-files
	$(SYNTH) --out $(SYN_DIR)/noopt $(PARAMS_noopt)
equiv: check-files
	$(EQUIV_FULL)
equiv-units: $(addprefix equiv-unit-,$(EQUIV_UNIT_LIST))
equiv-routed: $(addprefix equiv-routed-,$(EQUIV_UNITS))
equiv-routed-%: check-files
	$(EQUIV_ROUTED)
gate-test: synth-small
	$(GATE_SIM) --netlist $(SYN_DIR)/small/$(TOP).v --out $(BUILD)/gate --filelist dv/gate/tb_gate.f \
	  --rename $(TOP)_gate --test $(GATE_TEST)
gate-reset: synth-small
	$(GATE_SIM) --netlist $(SYN_DIR)/small/$(TOP).v --out $(BUILD)/gate --filelist dv/gate/tb_gate_reset.f \
	  --top tb_gate_reset --seed 1 -GNUM_ENGINES=1

# Layout unit by unit, each through synthesis and the router (syn/README.rst)
PNR_UNITS ?= engine lp regmeas
.PHONY: pnr
pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(PYTHON) syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

# Mutants: deliberate one-line faults, each applied to a copy of rtl/ and run
# against its test (dv/mutants/README.rst). MUTANT_BLOCK picks the table (track
# or acq), and MUTANT_UNITS names the units whose own tests pass.
MUTANT_BLOCK ?= track
ifeq ($(MUTANT_BLOCK),acq)
MUTANT_UNITS ?= in code seq fft mul acc res reg top
else
MUTANT_UNITS ?= smp sch rep cor engine meas reg top lp mon
endif
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --block '$(MUTANT_BLOCK)' --sim '$(SIM)' --units '$(MUTANT_UNITS)' $(MUTANT_ARGS)

# Line and branch coverage of the RTL, and the proofs
.PHONY: coverage formal
COV_JOBS ?= $(NPROC)
coverage: check-files
	$(PYTHON) dv/cov/run_cov.py --build '$(COV_BUILD)' --vcov '$(VERILATOR_COVERAGE)' \
	  --opt-fast '$(COV_OPT_FAST)' --out $(BUILD)/cov -j $(COV_JOBS)
formal:
	$(PYTHON) dv/formal/run_formal.py --sby '$(SBY)' --out $(BUILD)/formal -j $(NPROC)

# Acquisition engine: its own top, file lists and constraints
ACQ_TOP   := spt_acq_top
ACQ_RTL_F := rtl/spt_acq.f
ACQ_CHK_F := rtl/spt_acq_chk.f
ACQ_SDC   := syn/spt_acq_top.sdc
.PHONY: check-files-acq lint-acq elab-acq synth-acq

check-files-acq:
	@for l in $(ACQ_RTL_F) $(ACQ_CHK_F) $(MODELS_F); do \
	  [ -f $$l ] || { echo "ERROR: missing file list $$l"; exit 1; }; \
	  for f in $$(grep -v '^[[:space:]]*[-+]' $$l); do \
	    [ -f $$f ] || { echo "ERROR: missing file $$f (named in $$l)"; exit 1; }; \
	  done; \
	done
	@grep -qsE '^\s*module\s+$(ACQ_TOP)\b' $(call listed,$(ACQ_RTL_F)) /dev/null || \
	  { echo "ERROR: missing top: no file of $(ACQ_RTL_F) declares module $(ACQ_TOP)"; exit 1; }

lint-acq: TOP := $(ACQ_TOP)
lint-acq: check-files-acq
	@echo "== lint (acq): verilator"
	$(VERILATOR_LINT) $(WAIVERS) -f $(ACQ_RTL_F) -f $(MODELS_F) -f $(ACQ_CHK_F)
	@echo "== lint (acq): slang"
	$(SLANG_LINT) -f $(ACQ_RTL_F) -f $(MODELS_F) -f $(ACQ_CHK_F)

elab-acq: TOP := $(ACQ_TOP)
elab-acq: check-files-acq
	@echo "== elab (acq): synthesis lint"
	$(SYNTH_LINT) $(call SYNTH_MACROS,$(call listed,$(MODELS_F))) -f $(ACQ_RTL_F)

# Synthesis of the full-size acquisition engine at the slow corner
synth-acq: TOP := $(ACQ_TOP)
synth-acq: RTL_F := $(ACQ_RTL_F)
synth-acq: SYN_SDC := $(ACQ_SDC)
synth-acq: check-files-acq
	$(SYNTH) --out $(SYN_DIR)/acq

# Detection and false-detection rates of the full 4,092-chip search, in the
# NumPy model (CI runs a smaller count of trials as the test acq_detect)
.PHONY: acq-detect
acq-detect:
	$(PYTHON) dv/acq/py/acq_detect.py --seed 1 --noise-trials 300 --signal-trials 200 --jobs $(NPROC)
