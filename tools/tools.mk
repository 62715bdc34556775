# Tool command lines of Sampit-BB: the only place, with tools/sim, that names
# the tools. Included by the top-level Makefile, which gives TOP, the file
# lists and the -GNAME=VALUE overrides (all four tools take -G in that form).
# See tools/README.rst.

VERILATOR ?= verilator
SLANG     ?= slang
GATESYN   ?= gatesyn

# RTL lint. Verilator: every -Wall warning fails; waivers go in rtl/lint.vlt.
# slang: a second front end; its errors fail, its (default) warnings are shown.
VERILATOR_LINT = $(VERILATOR) --lint-only --quiet -Wall --top-module $(TOP)
SLANG_LINT     = $(SLANG) --quiet --top $(TOP)

# Synthesis lint (elab): refuses latches, combinational loops, undriven and
# multiply driven nets. Files of RAM macro models are read as trusted (--ours)
# and every module they declare stays a black box.
SYNTH_LINT   = $(GATESYN) lint --top $(TOP) --rules chip --no-latches
SYNTH_MACROS = $(foreach f,$(1),--ours $(f)) \
  $(foreach m,$(if $(1),$(shell sed -n 's/^[[:space:]]*module[[:space:]]\{1,\}\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' $(1))),--blackbox $(m))

# One simulation of a test: tools/sim FILELIST TOP SEED [-GNAME=VALUE|+plusarg]...
# (maps those words to the simulator poppy's options).
SIM = tools/sim

# Verilator build of the top-level testbench: shows that it compiles there.
# Warnings are shown but do not stop it; no -march=native.
VBUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -j $(NPROC)

# Tools that come preinstalled on the build machine; CI stops if one is missing.
REQUIRED_TOOLS = poppy $(GATESYN) $(VERILATOR) $(SLANG) $(SBY) yosys yices-smt2 $(VERILATOR_COVERAGE)
check-tools:
	@missing=0; for t in $(REQUIRED_TOOLS); do \
	  if command -v $$t >/dev/null; then echo "$$t: $$(command -v $$t)"; \
	  else echo "ERROR: $$t is not on PATH" >&2; missing=1; fi; \
	done; [ $$missing = 0 ]

# Synthesis: tools/synth runs gatesyn on tools/synth.tcl, then checks the
# reports and prints the summary. Slow corner (SS, 0.63 V, 100 C), RVT cells;
# the cell libraries come first, because the first library sets the time unit
# (ps here; the macros' own libraries are in ns). Each macro that the RAM
# wrapper uses is a module of the model files and has a library of its name.
# DONT_USE mirrors the platform's list for layout (no xp or x1p sizes, scan
# flops or clock gates), so that the router gets no barred cell.
ASAP7_LIB_DIR     ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS    = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib)
SYNTH_MACRO_CELLS  = $(shell sed -n 's/^[[:space:]]*module[[:space:]]\{1,\}\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' $(call listed,$(MODELS_F)))
SYNTH_DONT_USE     = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_PATHS       ?= 20
SYNTH_RESET       ?= rst_n
SYNTH = $(PYTHON) tools/synth --top $(TOP) --sdc $(SYN_SDC) -f $(RTL_F) --reset $(SYNTH_RESET) \
  $(foreach l,$(SYNTH_CELL_LIBS),--lib $(l)) \
  $(foreach m,$(SYNTH_MACRO_CELLS),--macro-lib $(ASAP7_LIB_DIR)/$(m).lib) \
  $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') \
  --threads $(NPROC) --paths $(SYNTH_PATHS)

# Layout: gatesyn, then laypnr under OpenROAD-flow-scripts, unit by unit
include tools/pnr.mk

# Coverage: each testbench built by Verilator with line, branch and cover-point
# counts (no -march=native), the data merged and annotated by verilator_coverage.
# COV_OPT_FAST sets the optimization of each testbench's evaluation code, and
# the rest is compiled at -O0. At -O0 the top-level test top_bpsk1_track took
# 6.5 times the CPU time it takes at -O1. The loop-processor testbench stays at
# -O0, because one of its generated files had not compiled after 6 CPU minutes
# at -O1 and its tests are short.
VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --coverage-line --coverage-user -MAKEFLAGS OPT_SLOW=-O0
COV_OPT_FAST = tb_top:-O1 tb_engine:-O1 tb_lp:-O0

# Formal proofs: SymbiYosys runs each task of dv/formal/*.sby (Yosys with
# read_slang, then abc pdr).
SBY ?= sby
include tools/netlist.mk

# Equivalence of mutants
include tools/eq.mk
