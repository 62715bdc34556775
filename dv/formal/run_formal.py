#!/usr/bin/env python3
"""Run every proof of dv/formal/*.sby and fail unless each one passes."""
import argparse
import concurrent.futures
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent


def sections(text):
    """Sections of an sby file as {name: [lines]}."""
    found, name = {}, None
    for line in text.splitlines():
        head = re.match(r"^\[(\w+)\]\s*$", line)
        if head:
            name = head.group(1)
            found[name] = []
        elif name and line.strip() and not line.lstrip().startswith("#"):
            found[name].append(line.strip())
    return found


def jobs(sby_files):
    """One job per task: (name, sby file, task or None, mode, depth or None)."""
    found = []
    for sby in sby_files:
        parts = sections(sby.read_text())
        tasks = [t.split(":")[0].split()[0] for t in parts.get("tasks", [])] or [None]
        for task in tasks:
            # Take the options of every task and those of this one ("task: key value")
            options = {}
            for line in parts.get("options", []):
                prefix = re.match(r"^(\w+):\s*(.*)$", line)
                if prefix:
                    if prefix.group(1) != task:
                        continue
                    line = prefix.group(2)
                if " " in line:
                    key, value = line.split(None, 1)
                    options[key] = value
            name = sby.stem + (f"_{task}" if task else "")
            found.append((name, sby, task, options.get("mode", "bmc"), options.get("depth")))
    return found


def run_one(job, sby_cmd, out, timeout):
    """Run one proof; return (name, status, seconds, note)."""
    name, sby, task, mode, depth = job
    workdir = out / name
    cmd = sby_cmd + ["-f", "-d", str(workdir), str(sby.relative_to(ROOT))] + ([task] if task else [])
    log = out / f"{name}.log"
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(f"# command: {shlex.join(cmd)}\n")
        handle.flush()
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = None
        except OSError as err:
            return name, "ERROR", 0.0, f"cannot start {cmd[0]}: {err.strerror}"
    secs = time.monotonic() - start
    text = log.read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else "ERROR"
    if code is None:
        status, note = "TIMEOUT", f"stopped after {timeout:g} s"
    elif status == "PASS" and code != 0:
        status, note = "ERROR", f"exit {code}"
    else:
        failed = re.findall(r"failed assertion (\S+)", text)
        note = f"failed {failed[0]}" if failed else ""
    return name, status, secs, note


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("names", nargs="*", help="run only these proofs (file stem or stem_task)")
    ap.add_argument("--sby", default="sby", help="proof tool command")
    ap.add_argument("--out", default="build/formal", type=Path)
    ap.add_argument("-j", "--jobs", type=int, default=4)
    ap.add_argument("--timeout", type=float, default=900, help="seconds a proof (default 900)")
    opt = ap.parse_args()

    todo = jobs(sorted(HERE.glob("*.sby")))
    if opt.names:
        unknown = set(opt.names) - {j[0] for j in todo} - {j[1].stem for j in todo}
        if unknown:
            sys.exit(f"run_formal: no such proof: {' '.join(sorted(unknown))}")
        todo = [j for j in todo if j[0] in opt.names or j[1].stem in opt.names]
    if not todo:
        sys.exit("run_formal: no proofs found in dv/formal")

    out = opt.out if opt.out.is_absolute() else ROOT / opt.out
    out.mkdir(parents=True, exist_ok=True)
    sby_cmd = shlex.split(opt.sby)
    print(f"run_formal: {len(todo)} proof(s), {opt.jobs} at a time, logs in {opt.out}/", flush=True)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, opt.jobs)) as pool:
        futures = [pool.submit(run_one, job, sby_cmd, out, opt.timeout) for job in todo]
        for fut in concurrent.futures.as_completed(futures):
            name, status, secs, note = fut.result()
            results[name] = (status, secs, note)
            print(f"{status:<8} {name:<22} {secs:7.1f} s  {note}", flush=True)

    # Summarize in list order
    rows = []
    for name, _sby, _task, mode, depth in todo:
        status, secs, note = results[name]
        kind = "full proof" if mode == "prove" else f"bounded, depth {depth or 20}"
        rows.append(f"{name:<22} {kind:<18} {status:<8} {secs:7.1f} s  {note}".rstrip())
    summary = "\n".join([f"{'proof':<22} {'kind':<18} {'status':<8} {'time':>9}"] + rows) + "\n"
    (out / "summary.txt").write_text(summary)
    print(summary, end="")

    failed = [name for name, (status, _, _) in results.items() if status != "PASS"]
    passed = len(results) - len(failed)
    print(f"formal: {passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
