#!/usr/bin/env python3
"""Run the mutant table."""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

# Tables of the two blocks: the tracking baseband and the acquisition engine
BLOCKS = {
    "track": dict(table="mutants.tsv", prefix="m", build="build/mutants"),
    "acq": dict(table="acq_mutants.tsv", prefix="a", build="build/acq_mutants"),
}
BUILD = Path(os.environ.get("MUTANT_BUILD", BLOCKS["track"]["build"]))
PROBE = """// Mutant run probe
module spt_mutant_probe;
  initial $display("mutant probe: simulation started");
endmodule
bind {top} spt_mutant_probe u_mutant_probe ();
"""
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "status"]


def read_tsv(path, columns):
    """Rows of a tab-separated table as dicts, comments and the header line dropped."""
    if not path.exists():
        return []
    lines = [line for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")]
    return [dict(zip(columns, line.split("\t"))) for line in lines if not line.startswith(columns[0] + "\t")]


def block_of(mutant_id):
    """Block whose table holds an id (m001 tracking, a001 acquisition), or None."""
    return next((name for name, block in BLOCKS.items() if mutant_id.startswith(block["prefix"])), None)


def find_row(mutant_id):
    """Row of an id from its block's table, or None; the work folder follows the block."""
    global BUILD
    block = BLOCKS.get(block_of(mutant_id))
    if block is None:
        return None
    BUILD = Path(os.environ.get("MUTANT_BUILD", block["build"]))
    return next((r for r in read_tsv(HERE / block["table"], COLUMNS) if r["id"] == mutant_id), None)


def copy_list(src, work, done):
    """Copy a file list into work/lists, its rtl/ paths pointing at the copy of rtl/; return the copy."""
    dest = work / "lists" / src
    if src not in done:
        done.add(src)
        lines = []
        for line in (ROOT / src).read_text().splitlines():
            nested = re.match(r"^(\s*-f\s+)(\S+)(.*)$", line)
            if nested:
                line = f"{nested.group(1)}{copy_list(nested.group(2), work, done)}{nested.group(3)}"
            else:
                line = re.sub(r"(^|[\s+])rtl/", rf"\g<1>{work}/rtl/", line)
            lines.append(line)
        (ROOT / dest).parent.mkdir(parents=True, exist_ok=True)
        (ROOT / dest).write_text("\n".join(lines) + "\n")
    return dest.as_posix()


def squeeze(text):
    return " ".join(text.split())


def find_line(lines, row):
    """Index of the row's line (spacing aside) and a note if it moved, or (None, "") if it is gone."""
    at = int(row["line"]) - 1
    if 0 <= at < len(lines) and squeeze(lines[at]) == squeeze(row["old"]):
        return at, ""
    same = [k for k, line in enumerate(lines) if squeeze(line) == squeeze(row["old"])]
    return (same[0], f"moved to line {same[0] + 1}") if len(same) == 1 else (None, "")


def apply(row, work):
    """Copy rtl/ to work and apply the row's change there; return a note, or None if the line is gone."""
    shutil.rmtree(ROOT / work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", ROOT / work / "rtl")
    if not row:
        return ""
    path = ROOT / work / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    at, note = find_line(lines, row)
    if at is None:
        return None
    lines[at] = re.match(r"\s*", lines[at]).group(0) + row["new"] + "\n"
    path.write_text("".join(lines))
    return note


def prepare(row, test, work):
    """Apply the row in work and write its file lists; return (note, simulator arguments)."""
    note = apply(row, work)
    if note is None:
        return "line gone", None
    flist, top, seed, extra = test[0], test[1], test[2], test[3:]
    probe = work / "probe.sv"
    (ROOT / probe).write_text(PROBE.format(top=top))
    top_list = ROOT / copy_list(flist, work, set())
    top_list.write_text(top_list.read_text() + f"{probe.as_posix()}\n")

    # Check that the test compiles the copy, and the mutated file among it
    sources = listed_sources(top_list)
    original = sorted(s for s in sources if s.is_relative_to(ROOT / "rtl"))
    if original:
        raise SystemExit(f"mutants: {name_of(row)}: list {flist} still names {original[0].relative_to(ROOT)}")
    if row and ROOT / work / row["file"] not in sources:
        raise SystemExit(f"mutants: {row['id']}: test {row['test']} does not compile {row['file']}")
    return note, [top_list.relative_to(ROOT).as_posix(), top, seed] + extra


def name_of(row):
    return row["id"] if row else "clean copy"


def listed_sources(flist):
    """Absolute source paths of a file list and its nested lists."""
    found = []
    for line in (ROOT / flist).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if len(words) > 1 and words[0] == "-f":
            found += listed_sources(words[1])
        elif words and not words[0].startswith(("+", "-")):
            found.append(ROOT / words[0])
    return found


def classify(name, row, test, sim, timeout):
    """Run one mutant (or, without a row, the clean copy); return (status, detail, seconds)."""
    work = BUILD / name
    note, args = prepare(row, test, work)
    if args is None:
        return note, f"'{row['old']}' not found in {row['file']}", 0.0
    passed, reason, secs, _ = run_tests.run_one(row["test"] if row else name, args, sim, timeout, ROOT / work)
    log = ROOT / work / f"{row['test'] if row else name}.log"
    text = log.read_text(errors="replace").splitlines()
    detail = ", ".join(x for x in (note, f"log {log.relative_to(ROOT)}") if x)
    if reason.startswith("timeout"):
        return "time-out", detail, secs
    if not any(line.startswith("mutant probe: simulation started") for line in text):
        return "build error", detail, secs
    if passed:
        return "survived", detail, secs
    failing = [line.strip() for line in text if not line.startswith("#")
               and re.search(r"TEST FAILED|\berror\b|fatal|assert|mismatch", line, re.I)]
    first = next((line for line in failing if "TEST FAILED" in line), failing[0] if failing else reason)
    return "killed", f"{first[:100]}; {detail}", secs


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("ids", nargs="*", help="run only these rows")
    ap.add_argument("--block", choices=sorted(BLOCKS), default="track",
                    help="table to run: track (mutants.tsv) or acq (acq_mutants.tsv)")
    ap.add_argument("--units", default="", help="run only the rows of these units (space separated)")
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    ap.add_argument("--timeout", type=float, default=900, help="seconds a run (default 900)")
    ap.add_argument("--sim", default="tools/sim", help="simulation command, as for dv/run_tests.py")
    ap.add_argument("--build", type=Path,
                    help="work folder (default build/mutants or build/acq_mutants by block, or MUTANT_BUILD)")
    opt = ap.parse_args()
    global BUILD
    block = BLOCKS[opt.block]
    BUILD = opt.build or Path(os.environ.get("MUTANT_BUILD", block["build"]))
    os.environ["MUTANT_BUILD"] = str(BUILD)

    # Read the tables and select the rows
    rows = read_tsv(HERE / block["table"], COLUMNS)
    waived = {r["id"]: r["reason"] for r in read_tsv(HERE / "waivers.tsv", ["id", "reason"])
              if block_of(r["id"]) == opt.block}
    proofs = {r["id"]: r["command"] for r in read_tsv(HERE / "equivalent.tsv", ["id", "command"])}
    if len(waived) > 2:
        sys.exit(f"mutants: more than two waivers of {block['table']} in dv/mutants/waivers.tsv")
    units = opt.units.split()
    rows = [r for r in rows if (not units or r["unit"] in units) and (not opt.ids or r["id"] in opt.ids)]
    if not rows:
        sys.exit(f"mutants: no rows selected (units '{opt.units}', ids {opt.ids})")
    tests = dict(run_tests.load_tests(ROOT / "dv/tests/tests.list"))
    tests.update(run_tests.load_tests(HERE / "tests/tests.list"))
    known_path = ROOT / "dv/tests/known_failing.list"
    known = set(run_tests.read_known(known_path))
    missing = sorted({r["test"] for r in rows} - set(tests))
    if missing:
        sys.exit(f"mutants: tests in neither tests.list: {' '.join(missing)}")
    sim = shlex.split(opt.sim)
    if "/" in sim[0] and not os.path.isabs(sim[0]):
        sim[0] = str(ROOT / sim[0])
    print(f"mutants: {block['table']}, {len(rows)} row(s), units {' '.join(sorted({r['unit'] for r in rows}))},"
          f" {opt.jobs} at a time, work in {BUILD}/", flush=True)
    start = time.monotonic()

    # Run each test on the clean copy first: a test that fails there kills nothing
    names = sorted({r["test"] for r in rows} - known)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, opt.jobs)) as pool:
        clean = dict(zip(names, pool.map(lambda t: classify(f"clean_{t}", None, tests[t], sim, opt.timeout), names)))
        for test, (status, detail, secs) in clean.items():
            print(f"clean      {test:<26} {secs:6.1f} s  {'passes' if status == 'survived' else status + ', ' + detail}",
                  flush=True)
        if any(status != "survived" for status, _, _ in clean.values()):
            sys.exit("mutants: a test fails on the clean copy of rtl/")

        # Run the mutants
        def one(row):
            if row["test"] in known:
                return "test known failing", "dv/tests/known_failing.list", 0.0
            return classify(row["id"], row, tests[row["test"]], sim, opt.timeout)

        results = {}
        for row, (status, detail, secs) in zip(rows, pool.map(one, rows)):
            if status == "survived" and row["id"] in proofs:
                proof = subprocess.run(proofs[row["id"]], shell=True, cwd=ROOT, capture_output=True, text=True)
                status = "equivalent" if proof.returncode == 0 else "survived"
                detail += f"; proof exit {proof.returncode}"
            if status == "survived" and row["id"] in waived:
                status, detail = "waived", waived[row["id"]]
            results[row["id"]] = status
            print(f"{row['id']:<5} {row['unit']:<6} {row['test']:<26} {status:<18} {secs:6.1f} s  {detail}",
                  flush=True)

    # Keep the statuses for draw.py, and summarize per unit
    kept = ROOT / BUILD / "results.tsv"
    merged = dict(line.split("\t") for line in kept.read_text().splitlines()) if kept.exists() else {}
    merged.update(results)
    kept.write_text("".join(f"{i}\t{status}\n" for i, status in sorted(merged.items())))
    columns = ["killed", "survived", "equivalent", "waived", "build error", "time-out", "line gone",
               "test known failing"]
    print(f"\n{'unit':<8}{'drawn':>6}" + "".join(f"{c:>{len(c) + 2}}" for c in columns))
    for unit in sorted({r["unit"] for r in rows}):
        got = [results[r["id"]] for r in rows if r["unit"] == unit]
        print(f"{unit:<8}{len(got):>6}" + "".join(f"{got.count(c):>{len(c) + 2}}" for c in columns))
    survivors = [i for i, s in results.items() if s == "survived"]
    print(f"mutants: {list(results.values()).count('killed')} killed, {len(survivors)} survived"
          f" {' '.join(survivors)} in {time.monotonic() - start:.0f} s")
    for status in ("build error", "line gone"):
        ids = [i for i, s in results.items() if s == status]
        if ids:
            print(f"mutants: {status}: {' '.join(ids)}; such rows leave the table and draw.py adds new ones")
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
