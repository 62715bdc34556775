#!/usr/bin/env python3
"""Prove a mutant equivalent."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

import run

SBY = """[options]
mode prove
depth {depth}

[engines]
smtbmc {solver}

[script]
read_slang {boxes}{files} --top {top}
prep -top {top}
{cut}
[files]
{paths}
"""


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("id", help="row of dv/mutants/mutants.tsv or acq_mutants.tsv")
    ap.add_argument("miter", help="miter module file; it instantiates MODULE and MODULE_mutant")
    ap.add_argument("sources", nargs="+", help="packages and interfaces the module needs")
    ap.add_argument("--depth", type=int, default=4, help="induction depth (default 4)")
    ap.add_argument("--solver", default="yices", help="solver of smtbmc (default yices)")
    ap.add_argument("--box", action="append", default=[],
                    help="module cut to a free black box in both copies (repeatable); the miter assumes "
                         "that both copies' boxes answer alike")
    ap.add_argument("--map-memories", action="store_true",
                    help="turn register arrays into single registers before the proof")
    opt = ap.parse_args()

    # Apply the row to a copy and rename the mutated module
    row = run.find_row(opt.id)
    if row is None:
        sys.exit(f"prove: no row {opt.id}")
    work = run.BUILD / opt.id / "proof"
    if run.apply(row, work) is None:
        sys.exit(f"prove: line of {opt.id} is gone")
    source = (run.ROOT / work / row["file"]).read_text()
    module = re.search(r"^module\s+(\w+)", source, re.M).group(1)
    (run.ROOT / work / "mutant.sv").write_text(re.sub(rf"^module\s+{module}\b", f"module {module}_mutant",
                                                      source, flags=re.M))

    # Run the miter
    paths = [run.ROOT / s for s in opt.sources] + [run.ROOT / row["file"], run.ROOT / work / "mutant.sv",
                                                   run.ROOT / opt.miter]
    top = Path(opt.miter).stem
    config = run.ROOT / work / f"{opt.id}.sby"
    config.write_text(SBY.format(depth=opt.depth, solver=opt.solver, top=top,
                                 boxes="".join(f"--blackboxed-module {m} " for m in opt.box),
                                 cut=("cutpoint -blackbox\n" if opt.box else "")
                                 + ("memory_map\nopt_clean\n" if opt.map_memories else ""),
                                 files=" ".join(p.name for p in paths),
                                 paths="\n".join(str(p) for p in paths)))
    print(f"prove: {opt.id} ({row['file']}:{row['line']}) against {module}, miter {opt.miter}", flush=True)
    done = subprocess.run(["sby", "-f", "-d", str(run.ROOT / work / "sby"), str(config)],
                          capture_output=True, text=True)
    print("\n".join(done.stdout.splitlines()[-3:]))
    return done.returncode


if __name__ == "__main__":
    sys.exit(main())
