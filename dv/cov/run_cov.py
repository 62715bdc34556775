#!/usr/bin/env python3
"""Line and branch coverage of the RTL: build the testbenches with coverage,
run their tests of dv/tests/tests.list, merge the data and report."""
import argparse
import collections
import hashlib
import os
import queue as queue_module
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

BENCHES = {"dv/lp_tb/tb_lp.f": "tb_lp", "dv/tb/tb_top.f": "tb_top", "dv/eng_tb/tb_engine.f": "tb_engine"}
COVER_FILE = "dv/cov/spt_cov_points.sv"
TARGET = 90.0

# Units of the summary, by file name prefix; the first match wins
UNITS = [("Sample input", ("rtl/spt_smp",)), ("Scheduler", ("rtl/spt_sch",)),
         ("Replica", ("rtl/spt_rep",)), ("Correlator", ("rtl/spt_cor",)),
         ("Engine wrapper", ("rtl/spt_engine",)), ("Loop processor", ("rtl/spt_lp",)),
         ("Lock monitor", ("rtl/spt_mon",)), ("Measurements", ("rtl/spt_meas",)),
         ("Registers", ("rtl/spt_reg",)), ("Top level", ("rtl/spt_top",)),
         ("RAM wrapper and package", ("rtl/ram/", "rtl/spt_pkg"))]


def rtl_file(path):
    """RTL counted for coverage: rtl/, less the checkers and the macro models."""
    return path.startswith("rtl/") and not path.startswith(("rtl/chk/", "rtl/ram/models/"))


def log(text):
    print(text, flush=True)


# Test selection

def read_runs(path):
    """Coverage runs that differ from tests.list: name -> (plusargs to set, or None to leave it out, reason)."""
    runs = {}
    for num, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [f.strip() for f in line.split("|")]
        words = fields[1].split() if len(fields) == 3 else []
        left_out = words == ["out"]
        if len(fields) != 3 or not fields[2] or not words or not (left_out or all(w.startswith("+") for w in words)):
            sys.exit(f"{path}:{num}: want 'name | +plusargs or out | reason': {line}")
        runs[fields[0]] = (None if left_out else words, fields[2])
    return runs


def read_durations(path):
    """CPU seconds of each build and test in a previous run, to start the longest first."""
    found = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and not line.startswith("#"):
                found[words[0]] = float(words[1])
    return found


def read_leave_out(path):
    """Files left out of coverage builds: [(path prefix, builds, reason)].

    builds is "all", or -GNAME for the builds that override parameter NAME.
    """
    rules = []
    for num, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in line.split("|")]
        if len(fields) != 3 or not all(fields) or not (fields[1] == "all" or fields[1].startswith("-G")):
            sys.exit(f"{path}:{num}: want 'path prefix | all or -GNAME | reason': {line}")
        rules.append((fields[0], fields[1], fields[2]))
    return rules


def leave_out_for(rules, params):
    """Path prefixes left out of a build with these -G overrides."""
    names = {p.split("=", 1)[0] for p in params}
    return [(prefix, reason) for prefix, builds, reason in rules if builds == "all" or builds in names]


def expand_list(flist, leave_out, dropped):
    """Lines of a file list with nested lists expanded and left-out files dropped."""
    lines = []
    for line in (ROOT / flist).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("//") or words[0].startswith("#"):
            continue
        if words[0] == "-f" and len(words) > 1:
            lines += expand_list(words[1], leave_out, dropped)
        elif not words[0].startswith(("-", "+")) and any(words[0].startswith(p) for p, _ in leave_out):
            dropped.add(words[0])
        else:
            lines.append(line.strip())
    return lines


def defaults(flist, top):
    """Parameter defaults of a testbench top, as integers where they parse."""
    found = {}
    for line in (ROOT / flist).read_text().splitlines():
        path = line.strip()
        if path.endswith(f"/{top}.sv") and (ROOT / path).exists():
            text = (ROOT / path).read_text()
            for name, value in re.findall(r"parameter\s+(?:\w+\s+)?(\w+)\s*=\s*([\w']+)", text):
                found[name] = number(value)
    return found


def number(value):
    """Integer value of a Verilog literal such as 8, 1'b1 or 'h10, else the text."""
    match = re.fullmatch(r"(?:\d*)'([bdh])(\w+)", value)
    try:
        if match:
            return int(match.group(2), {"b": 2, "d": 10, "h": 16}[match.group(1)])
        return int(value)
    except ValueError:
        return value


def build_params(extra, known):
    """The -G overrides that differ from the defaults, sorted."""
    params = []
    for arg in extra:
        if arg.startswith("-G") and "=" in arg:
            name, value = arg[2:].split("=", 1)
            if known.get(name) != number(value):
                params.append(arg)
    return sorted(params)


def set_plusargs(extra, changes):
    """Replace or add +NAME=VALUE plusargs."""
    out = list(extra)
    for change in changes:
        key = change.split("=", 1)[0]
        out = [a for a in out if a.split("=", 1)[0] != key]
        out.append(change)
    return out


# Builds and runs

def build_key(flist, top, params):
    text = " ".join([flist, top] + params)
    return f"{top}_{hashlib.sha1(text.encode()).hexdigest()[:8]}"


RUNNING = set()


def stop_children(signum, _frame):
    """Stop every build and test still running, and leave with a failure."""
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    log(f"run_cov: stopped by signal {signum}; the run failed")
    os._exit(128 + signum)


def run_logged(cmd, logfile, timeout):
    """Run a command with its output in logfile.

    Returns (exit code or None on timeout, wall seconds, CPU seconds of the
    command and the processes it waited for).
    """
    start = time.monotonic()
    cpu = 0.0
    with open(logfile, "w") as out:
        out.write(f"# command: {shlex.join(cmd)}\n")
        out.flush()
        try:
            proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as err:
            out.write(f"# cannot start {cmd[0]}: {err.strerror}\n")
            return 127, time.monotonic() - start, cpu
        RUNNING.add(proc.pid)
        # Reap the child here rather than through Popen, to read its CPU time
        code = None
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                proc.returncode = code
                cpu = usage.ru_utime + usage.ru_stime
                break
            if time.monotonic() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                _, _, usage = os.wait4(proc.pid, 0)
                proc.returncode = -9
                cpu = usage.ru_utime + usage.ru_stime
                out.write(f"# stopped after {timeout:.0f} s\n")
                break
            time.sleep(0.5)
        RUNNING.discard(proc.pid)
    return code, time.monotonic() - start, cpu


def test_verdict(logfile, code, pattern=None):
    """Reasons a test failed, by the rules of dv/run_tests.py, and with the PATTERN
    of a known-failing entry why a failure is not the listed one (None if it is)."""
    lines = logfile.read_text(errors="replace").splitlines()[1:]
    return run_tests.verdict(lines, code, code is None, pattern)


# Coverage data

def read_points(path):
    """Points of a coverage file as dicts with their count."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        fields["count"] = int(count)
        points.append(fields)
    return points


def write_points(path, points):
    """Write points in the coverage file format, one per source point."""
    order = ["f", "l", "n", "t", "page", "o", "S", "h"]
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for p in points:
            key = "".join(f"\x01{k}\x02{p[k]}" for k in order if k in p)
            out.write(f"C '{key}' {p['count']}\n")


def merge_sources(points):
    """One point per source location and kind, hit when any instance or build hit it."""
    merged = {}
    for p in points:
        key = (p.get("f"), p.get("l"), p.get("n"), p.get("t"), p.get("o"), p.get("page", "").split("/")[0])
        if key in merged:
            merged[key]["count"] += p["count"]
        else:
            q = {k: v for k, v in p.items() if k != "h"}
            merged[key] = q
    return list(merged.values())


def read_holes(path):
    """Cover bins allowed to stay unhit: name -> reason."""
    holes = {}
    for num, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in line.split("|")]
        if len(fields) != 2 or not all(fields):
            sys.exit(f"{path}:{num}: want 'cover bin | reason and the test that could fill it': {line}")
        holes[fields[0]] = fields[1]
    return holes


def cover_points(points):
    """Cover properties and covergroup bins of the cover file: [(name, hits)], in file order."""
    found = collections.OrderedDict()
    for p in sorted(points, key=lambda p: (int(p.get("l", 0)), p.get("h", ""))):
        if p.get("f") != COVER_FILE:
            continue
        if p.get("t") == "covergroup":
            name = p.get("h", "?")
        elif p.get("t") not in ("line", "branch"):
            name = p.get("o", "?")
        else:
            continue
        found[name] = found.get(name, 0) + p["count"]
    return list(found.items())


def unit_of(path):
    return next((name for name, prefixes in UNITS if path.startswith(prefixes)), "Other")


def read_low_units(path):
    """Units allowed below the target: name -> reason."""
    units = {}
    if not path.exists():
        return units
    names = {name for name, _ in UNITS} | {"Other"}
    for num, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in line.split("|")]
        if len(fields) != 2 or not all(fields) or fields[0] not in names:
            sys.exit(f"{path}:{num}: want 'unit | reason', with a unit of the summary: {line}")
        units[fields[0]] = fields[1]
    return units


def read_exclusions(path):
    """Exclusions: (file, text on the line, reason), each with a reason."""
    rules = []
    for num, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in line.split("|")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"{path}:{num}: want 'file | text of the line | reason': {line}")
        rules.append((num, fields[0], fields[1], fields[2]))
    return rules


def apply_exclusions(points, rules):
    """Drop excluded points; return (kept, {rule line: points dropped})."""
    sources = {}
    used = collections.Counter()
    kept = []
    for p in points:
        f = p["f"]
        if f not in sources:
            sources[f] = (ROOT / f).read_text(errors="replace").splitlines() if (ROOT / f).exists() else []
        text = sources[f][int(p["l"]) - 1] if 0 < int(p["l"]) <= len(sources[f]) else ""
        hit = [num for num, file, what, _ in rules if file == f and what in text]
        if hit:
            used[hit[0]] += 1
        else:
            kept.append(p)
    return kept, used


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--build", required=True,
                    help="coverage build command; gets --top-module, -Mdir, -f, -G and -j")
    ap.add_argument("--opt-fast", default="",
                    help="optimization of each testbench's evaluation code, as TOP:LEVEL words (tb_top:-O1)")
    ap.add_argument("--vcov", default="verilator_coverage", help="coverage merge and report command")
    ap.add_argument("--out", default="build/cov", type=Path)
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    ap.add_argument("--timeout", type=float, default=2400, help="seconds a build or a test")
    ap.add_argument("--list", default="dv/tests/tests.list", type=Path)
    ap.add_argument("--known", default="dv/tests/known_failing.list", type=Path)
    ap.add_argument("--report-only", action="store_true",
                    help="skip the builds and runs, and report the data a previous run left in OUT/data")
    ap.add_argument("names", nargs="*", help="run only these tests (the figures then cover them alone)")
    opt = ap.parse_args()
    start = time.monotonic()
    signal.signal(signal.SIGTERM, stop_children)
    signal.signal(signal.SIGINT, stop_children)

    out = opt.out if opt.out.is_absolute() else ROOT / opt.out
    for sub in ("obj", "logs", "data"):
        (out / sub).mkdir(parents=True, exist_ok=True)
    failures = []
    if opt.report_only:
        log(f"run_cov: report only, on the data in {opt.out}/data; the test results are those of that run")
        return report(opt, out, failures, start)
    for old in (out / "data").glob("*.dat"):
        old.unlink()

    # Pick the tests of the three testbenches
    tests = [(n, a) for n, a in run_tests.load_tests(ROOT / opt.list) if a[0] in BENCHES]
    if opt.names:
        unknown = set(opt.names) - {n for n, _ in tests}
        if unknown:
            sys.exit(f"run_cov: not tests of the three benches: {' '.join(sorted(unknown))}")
        tests = [(n, a) for n, a in tests if n in opt.names]
    if not tests:
        sys.exit(f"run_cov: no tests of {', '.join(BENCHES)} in {opt.list}")
    known_path = ROOT / opt.known
    known = run_tests.read_known(known_path)
    runs = read_runs(HERE / "runs.txt")
    unknown = set(runs) - {n for n, _ in run_tests.load_tests(ROOT / opt.list)}
    if unknown:
        sys.exit(f"run_cov: dv/cov/runs.txt names tests not in {opt.list}: {' '.join(sorted(unknown))}")

    plan = []
    tops = {flist: defaults(flist, top) for flist, top in BENCHES.items()}
    for name, (flist, top, seed, *extra) in tests:
        if name in runs and runs[name][0] is None:
            log(f"run_cov: {name} left out ({runs[name][1]})")
            continue
        params = build_params(extra, tops[flist])
        plusargs = [a for a in extra if a.startswith("+")]
        if name in runs:
            plusargs = set_plusargs(plusargs, runs[name][0])
            log(f"run_cov: {name} runs with {' '.join(runs[name][0])} ({runs[name][1]})")
        plan.append((name, flist, top, seed, params, plusargs))
    builds = {}
    for name, flist, top, seed, params, plusargs in plan:
        builds.setdefault(build_key(flist, top, params), (flist, top, params))
    log(f"run_cov: {len(plan)} test(s) on {len(builds)} build(s), {opt.jobs} jobs, output in {opt.out}/")

    # Write each build's file list
    leave_out = read_leave_out(HERE / "leave_out.txt")
    (out / "lists").mkdir(exist_ok=True)
    for key, (flist, top, params) in builds.items():
        dropped = set()
        rules = leave_out_for(leave_out, params)
        (out / "lists" / f"{key}.f").write_text("\n".join(expand_list(flist, rules, dropped)) + "\n")
        if dropped:
            log(f"run_cov: build {top} {' '.join(params) or '(defaults)'} leaves out {' '.join(sorted(dropped))}"
                f" ({'; '.join(r for _, r in rules)})")

    # Rank the jobs by the time still to go after them, from the durations of
    # an earlier run, so that the longest chain of build and test starts first.
    # A job with no recorded duration counts as long.
    durations = read_durations(HERE / "durations.txt")
    unknown_secs = max(durations.values(), default=600.0)
    build_name = {key: "build:" + "+".join([top] + params) for key, (_, top, params) in builds.items()}
    tests_of = collections.defaultdict(list)
    for test in plan:
        tests_of[build_key(test[1], test[2], test[4])].append(test)
    longest_test = {key: max(durations.get(t[0], unknown_secs) for t in tests_of[key]) for key in builds}
    build_jobs = 2
    build_cmd = shlex.split(opt.build)
    levels = dict(word.split(":", 1) for word in opt.opt_fast.split() if ":" in word)
    missing = sorted({top for _, top, _ in builds.values()} - set(levels))
    if missing:
        sys.exit(f"run_cov: --opt-fast gives no level for {' '.join(missing)}")
    results = {}
    spent = {}

    def build(key):
        flist, top, params = builds[key]
        cmd = build_cmd + ["-MAKEFLAGS", f"OPT_FAST={levels[top]}", "-j", str(build_jobs), "--top-module", top, "-Mdir", str(out / "obj" / key),
                           "-f", str((out / "lists" / f"{key}.f").relative_to(ROOT)), COVER_FILE] + params
        code, secs, cpu = run_logged(cmd, out / "logs" / f"build_{key}.log", opt.timeout)
        spent[build_name[key]] = (secs, cpu)
        binary = out / "obj" / key / f"V{top}"
        ok = code == 0 and binary.exists()
        log(f"{'BUILT' if ok else 'FAIL':<10} {top} {' '.join(params) or '(defaults)':<40} {secs:6.1f} s,"
            f" {cpu:6.1f} s CPU" + ("" if ok else f"  see {opt.out}/logs/build_{key}.log"))
        return ok

    def run(test):
        name, flist, top, seed, params, plusargs = test
        key = build_key(flist, top, params)
        cmd = [str(out / "obj" / key / f"V{top}"), f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{out / 'data' / (name + '.dat')}"] + plusargs
        logfile = out / "logs" / f"{name}.log"
        code, secs, cpu = run_logged(cmd, logfile, opt.timeout)
        spent[name] = (secs, cpu)
        reasons, unknown = test_verdict(logfile, code, known[name][0] if name in known else None)
        return reasons, unknown, secs, cpu

    def judge(name, reasons, unknown, secs, cpu):
        if not reasons:
            status, note = "PASS", ""
        elif name in known and unknown is None:
            status, note = "KNOWN-FAIL", f"  ({'; '.join(reasons)}; known: {known[name][1]})"
        else:
            status, note = "FAIL", f"  ({'; '.join(reasons)}) see {opt.out}/logs/{name}.log"
            failures.append(f"{name}: {'; '.join(reasons)}")
        results[name] = status
        log(f"{status:<10} {name:<32} {secs:7.1f} s, {cpu:7.1f} s CPU{note}")

    # One queue of builds and tests, at most JOBS at once; a build's tests
    # join the queue when it is done
    queue = queue_module.PriorityQueue()
    lock = threading.Lock()
    left = [len(builds)]
    order = 0
    for key in builds:
        rank = durations.get(build_name[key], unknown_secs) + longest_test[key]
        queue.put((-rank, order, "build", key))
        order += 1

    def worker():
        nonlocal order
        while True:
            _, _, kind, item = queue.get()
            if kind == "stop":
                return
            try:
                if kind == "build":
                    ok = build(item)
                else:
                    reasons, unknown, secs, cpu = run(item)
            except Exception as err:  # a fault here must fail the run, not hang it
                ok, reasons, unknown, secs, cpu = False, [f"run_cov fault: {err!r}"], "run_cov fault", 0.0, 0.0
            if kind == "build":
                with lock:
                    for test in tests_of[item]:
                        if ok:
                            queue.put((-durations.get(test[0], unknown_secs), order, "test", test))
                            order += 1
                            left[0] += 1
                        else:
                            failures.append(f"{test[0]}: build failed")
            else:
                with lock:
                    judge(item[0], reasons, unknown, secs, cpu)
            with lock:
                left[0] -= 1
                if left[0] == 0:
                    for _ in range(opt.jobs):
                        queue.put((float("inf"), 0, "stop", None))

    threads = [threading.Thread(target=worker) for _ in range(opt.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    # Record the durations for the next run's order, and the CPU time in all
    with open(out / "durations.txt", "w") as record:
        record.write("# CPU seconds of each coverage build and test, written by dv/cov/run_cov.py\n")
        for name in sorted(spent):
            record.write(f"{name} {spent[name][1]:.1f}\n")
    cpu_total = sum(cpu for _, cpu in spent.values())
    log(f"run_cov: builds and tests took {cpu_total:.0f} s of CPU in all"
        f" ({sum(c for n, (_, c) in spent.items() if n.startswith('build:')):.0f} s in builds),"
        f" {time.monotonic() - start:.0f} s wall; durations in {opt.out}/durations.txt")

    return report(opt, out, failures, start)


def report(opt, out, failures, start):
    """Merge the data of every test, report it and judge the run."""
    data = sorted((out / "data").glob("*.dat"))
    if not data:
        failures.append("no coverage data written")
        log("run_cov: no coverage data written")
        return report_end(failures, start)
    merged = out / "merged.dat"
    code, _, _ = run_logged(shlex.split(opt.vcov) + ["--write", str(merged)] + [str(d) for d in data],
                         out / "logs" / "merge.log", opt.timeout)
    if code != 0 or not merged.exists():
        failures.append(f"merge failed, see {opt.out}/logs/merge.log")
        return report_end(failures, start)
    log(f"run_cov: merged {len(data)} data file(s) into {opt.out}/merged.dat")

    # Keep the RTL, one point per source location, less the exclusions
    points = read_points(merged)
    rtl = merge_sources([p for p in points if rtl_file(p.get("f", "")) and p.get("t") in ("line", "branch")])
    rules = read_exclusions(HERE / "exclusions.txt")
    kept, used = apply_exclusions(rtl, rules)
    for num, file, what, reason in rules:
        if not used[num]:
            log(f"run_cov: note: exclusion at dv/cov/exclusions.txt:{num} ({file}: {what}) matches no point")
    write_points(out / "rtl.dat", kept)
    run_logged(shlex.split(opt.vcov) + ["--annotate", str(out / "annotated"), str(out / "rtl.dat")],
               out / "logs" / "annotate.log", opt.timeout)

    # Report each file and the total
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for p in kept:
        row = table[p["f"]]
        base = 0 if p["t"] == "line" else 2
        row[base + 1] += 1
        row[base] += p["count"] > 0
    lines = [f"{'file':<28} {'lines':>14} {'branches':>16}"]
    total = [0, 0, 0, 0]
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for f in sorted(table):
        row = table[f]
        total = [a + b for a, b in zip(total, row)]
        units[unit_of(f)] = [a + b for a, b in zip(units[unit_of(f)], row)]
        lines.append(f"{f[4:]:<28} {row[0]:>5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}%"
                     f" {row[2]:>5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}%")
    line_pct, branch_pct = percent(total[0], total[1]), percent(total[2], total[3])
    lines.append(f"{'total':<28} {total[0]:>5}/{total[1]:<5} {line_pct:5.1f}%"
                 f" {total[2]:>5}/{total[3]:<5} {branch_pct:5.1f}%")
    lines.append(f"excluded points: {sum(used.values())} ({len(rules)} exclusions)")

    # Report each unit and name those below the target
    lines.append("")
    lines.append(f"{'unit':<28} {'lines':>14} {'branches':>16}")
    order = [name for name, _ in UNITS] + ["Other"]
    low_units = read_low_units(HERE / "low_units.txt")
    unlisted_units = []
    for name in sorted(units, key=order.index):
        row = units[name]
        low = ""
        if min(percent(row[0], row[1]), percent(row[2], row[3])) < TARGET:
            low = "  below target" + (" (listed)" if name in low_units else " (not listed)")
            if name not in low_units:
                unlisted_units.append(name)
        lines.append(f"{name:<28} {row[0]:>5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}%"
                     f" {row[2]:>5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}%{low}")
    for name in sorted(low_units, key=lambda n: order.index(n) if n in order else len(order)):
        row = units.get(name)
        if row and min(percent(row[0], row[1]), percent(row[2], row[3])) < TARGET:
            lines.append(f"  {name}: {low_units[name]}")
        else:
            lines.append(f"note: dv/cov/low_units.txt names {name}, which is not below target: take it off")

    # Report the cover points; a bin never hit must be a listed hole
    holes = read_holes(HERE / "holes.txt")
    covers = cover_points(points)
    lines.append("")
    lines.append(f"{'cover point':<64} {'hits':>10}")
    unlisted, listed = [], []
    for name, hits in covers:
        mark = ""
        if hits == 0:
            mark = "  HOLE (listed)" if name in holes else "  HOLE (not listed)"
            (listed if name in holes else unlisted).append(name)
        elif name in holes:
            mark = "  hit, listed as a hole: take it off dv/cov/holes.txt"
        lines.append(f"{name:<64} {hits:>10}{mark}")
    hit = sum(1 for _, hits in covers if hits)
    lines.append(f"cover points: {hit} of {len(covers)} hit, {len(listed)} listed holes,"
                 f" {len(unlisted)} unlisted holes")
    if listed:
        lines.append("")
        lines.append("listed holes:")
        lines += [f"  {name}: {holes[name]}" for name in listed]
    stale = sorted(set(holes) - {name for name, _ in covers})
    for name in stale:
        lines.append(f"note: dv/cov/holes.txt names {name}, which is not a cover point")
    if not covers:
        failures.append("no cover points in the coverage data")
    declared = re.findall(r"^\s*covergroup\s+(\w+)", (ROOT / COVER_FILE).read_text(), re.M)
    for group in declared:
        if not any(name.startswith(group + ".") for name, _ in covers):
            lines.append(f"covergroup {group}: no data (no instance ran)")
            failures.append(f"covergroup {group} of {COVER_FILE} has no data")
    report = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(report)
    log(report)

    if line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.1f}% is below {TARGET:.0f}%")
    if branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {TARGET:.0f}%")
    for name in unlisted:
        failures.append(f"cover point {name} never hit and not listed in dv/cov/holes.txt")
    for name in unlisted_units:
        failures.append(f"unit {name} is below {TARGET:.0f}% and not listed in dv/cov/low_units.txt")
    return report_end(failures, start)


def report_end(failures, start):
    for failure in failures:
        log(f"run_cov: FAIL: {failure}")
    log(f"coverage: {'passed' if not failures else 'failed'} in {time.monotonic() - start:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
