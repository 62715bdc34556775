#!/usr/bin/env python3
"""Prove a mutant equivalent to the RTL it came from, from reset, with the equivalence checker."""
import argparse
import os
import shlex
import subprocess
import sys

import run


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("id", help="row of dv/mutants/mutants.tsv or acq_mutants.tsv")
    ap.add_argument("sources", nargs="+", help="packages, models and any view module the top needs")
    ap.add_argument("--top", required=True, help="top module compared, the mutated module or a view of it")
    ap.add_argument("--box", action="append", default=[],
                    help="module that both sides keep as a black box, compared at its pins (repeatable)")
    ap.add_argument("--check", default=os.environ.get("MUTANT_EQUIV", "tools/mutant_equiv"),
                    help="equivalence command, called as CHECK TOP GOLD.f MUTANT.f OUT (default tools/mutant_equiv)")
    opt = ap.parse_args()

    # Apply the row to a copy
    row = run.find_row(opt.id)
    if row is None:
        sys.exit(f"equiv: no row {opt.id}")
    work = run.BUILD / opt.id / "equiv"
    if run.apply(row, work) is None:
        sys.exit(f"equiv: line of {opt.id} is gone")

    # Write one file list for the RTL and one for the mutant
    out = run.ROOT / work
    sources = [str(run.ROOT / s) for s in opt.sources]
    (out / "gold.f").write_text("\n".join(sources + [str(run.ROOT / row["file"])]) + "\n")
    (out / "mutant.f").write_text("\n".join(sources + [str(out / row["file"])]) + "\n")

    # Run the check
    cmd = shlex.split(opt.check)
    if "/" in cmd[0] and not os.path.isabs(cmd[0]):
        cmd[0] = str(run.ROOT / cmd[0])
    cmd += [opt.top, str(out / "gold.f"), str(out / "mutant.f"), str(out / "check")]
    print(f"equiv: {opt.id} ({row['file']}:{row['line']}), top {opt.top}, work in {work}/check", flush=True)
    env = dict(os.environ, MUTANT_EQUIV_BOXES=" ".join(opt.box))
    if opt.box:
        print(f"equiv: black boxes {' '.join(opt.box)}", flush=True)
    done = subprocess.run(cmd, cwd=run.ROOT, capture_output=True, text=True, env=env)
    print("\n".join((done.stdout + done.stderr).splitlines()[-3:]))
    print(f"equiv: {opt.id} {'equivalent' if done.returncode == 0 else f'not proved (exit {done.returncode})'}")
    return done.returncode


if __name__ == "__main__":
    sys.exit(main())
