# Equivalence of surviving mutants: dv/mutants/equiv.py calls MUTANT_EQUIV, which
# writes gatesyn's reference of the RTL, maps the mutant to Yosys's gate cells and
# runs eqcheck in mode reset (tools/README.rst). MUTANT_EQUIV_WALL caps each run.
MUTANT_EQUIV      ?= tools/mutant_equiv
MUTANT_EQUIV_WALL ?= 900
export MUTANT_EQUIV MUTANT_EQUIV_WALL
REQUIRED_TOOLS += eqcheck
