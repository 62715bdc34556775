#!/usr/bin/env python3
r"""Run the tests of dv/tests/tests.list on the simulator, in parallel.

tests.list, one test a line (# starts a comment):
    name  filelist  top  seed  [-GNAME=VALUE | +plusarg ...]
Each test runs as `SIM filelist top seed extra...` from the repository root
(SIM defaults to tools/sim, which maps these words to the simulator's options)
with its log in build/test/<name>.log. A filelist ending in .py names a Python
test instead, run as `python3 script --seed seed extra...` (top is ignored).

A test passes when the simulator exits 0, within the timeout, and its output
has a line starting "TEST PASSED" and no line containing "TEST FAILED",
"Error", "ERROR" or "FATAL", the failure lines of the log.

dv/tests/known_failing.list, one test a line:
    name  PATTERN  reason...
PATTERN is one Python regular expression without whitespace (write a space
as \s and # as \x23). A listed test that fails counts as KNOWN-FAIL, and
does not fail the run, only when it ran to its end (within the timeout, with
exit code 0 for a simulator test, or 0 or 1 for a Python test) and its log
has at least one failure line, each of which PATTERN finds with re.search. Any other failure
of a listed test is a FAIL, printed with the reason. A listed test that
passes is reported as PASS, with a note to take it off the list.
Exit status: 0 if every test passed or failed as listed, 1 if not or if a
list is bad.

With --seeds N, every test whose stimulus is random runs at N other seeds
instead of its listed one: 1000 * seed + k for k = 1 to N, so each run can be
repeated by hand. --seed-first K starts the sweep at k = K instead of 1, to
resume an unfinished sweep. The sweep runs round by round (every test at
k = K, then every test at K + 1, and so on), and within a round the tests
start longest first, by the time each took in the logs of --times (default
the log folder); a test without a log there starts first. A test counts as random when a source of its testbench (the
dv/ files of its filelist and the .svh files of its include folders) draws
random numbers, or, for a Python test, when the script seeds a generator.
Tests with fixed stimulus are named and skipped. Logs are NAME.sSEED.log, and
every failure is printed again at the end with its seed.

SIGINT ends the running simulations at once. SIGTERM lets them finish but
starts no other, then prints the summary and the runs that did not start.
"""
import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BAD_WORDS = ("TEST FAILED", "Error", "ERROR", "FATAL")
# A simulator test that misses only a target ends normally; a Python test exits 1
SIM_EXITS = (0,)
SCRIPT_EXITS = (0, 1)
RANDOM_CALLS = re.compile(r"\$urandom|\$random|\brandomize\s*\(|\$dist_")
PYTHON_RANDOM = re.compile(r"default_rng|np\.random\.|\brandom\.seed")
SEED_STRIDE = 1000


def read_list(path, min_fields):
    """Rows of a list file: (line number, fields), comments and blanks dropped."""
    rows = []
    for num, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        if len(fields) < min_fields:
            sys.exit(f"{path}:{num}: want at least {min_fields} fields: {line.strip()}")
        rows.append((num, fields))
    return rows


def read_known(path):
    """Entries of the known-failing list: name -> (compiled PATTERN, reason)."""
    known = {}
    if not path.exists():
        return known
    for num, f in read_list(path, 3):
        name, pattern, reason = f[0], f[1], " ".join(f[2:])
        if name in known:
            sys.exit(f"{path}:{num}: test {name} listed twice")
        try:
            known[name] = (re.compile(pattern), reason)
        except re.error as err:
            sys.exit(f"{path}:{num}: PATTERN of {name} is not a regular expression: {err}")
    return known


def failure_lines(lines):
    """Lines of a log that fail its test: those with a word of BAD_WORDS."""
    return [line for line in lines if any(word in line for word in BAD_WORDS)]


def unknown_failure(lines, code, timed_out, pattern, normal_exits=SIM_EXITS):
    """Why a failed run of a listed test is not the failure its entry names, or None if it is.

    code is the exit code (negative for a signal), timed_out whether the runner stopped it,
    normal_exits the codes of a run that reached its end (SCRIPT_EXITS for a Python test).
    """
    if timed_out:
        return "timed out"
    if code not in normal_exits:
        return f"did not run to its end (exit {code})"
    failing = failure_lines(lines)
    if not failing:
        return "no failure line in the log"
    for line in failing:
        if not pattern.search(line):
            return f"failure not named by its entry: {line.strip()[:200]}"
    return None


def verdict(lines, code, timed_out, pattern=None, normal_exits=SIM_EXITS, timeout_text="timeout"):
    """Reasons a run failed (empty when it passed), and with the PATTERN of a
    known-failing entry why a failure is not the listed one (None if it is)."""
    reasons = []
    if timed_out:
        reasons.append(timeout_text)
    elif code != 0:
        reasons.append(f"exit {code}")
    if not any(line.strip().startswith("TEST PASSED") for line in lines):
        reasons.append("no TEST PASSED")
    for word in BAD_WORDS:
        if any(word in line for line in lines):
            reasons.append(f"'{word}' in log")
    unknown = None
    if reasons and pattern is not None:
        unknown = unknown_failure(lines, code, timed_out, pattern, normal_exits)
        reasons.append("the listed failure" if unknown is None else f"not the listed failure: {unknown}")
    return reasons, unknown


def load_tests(path):
    tests, seen = [], set()
    for num, f in read_list(path, 4):
        name, flist, top, seed, extra = f[0], f[1], f[2], f[3], f[4:]
        if name in seen:
            sys.exit(f"{path}:{num}: test {name} named twice")
        if not seed.isdigit():
            sys.exit(f"{path}:{num}: seed of {name} is not a number: {seed}")
        seen.add(name)
        tests.append((name, [flist, top, seed] + extra))
    return tests


def list_sources(flist, seen=None):
    """Testbench sources of a filelist: its dv/ files, nested lists and include folders' .svh files."""
    seen = set() if seen is None else seen
    sources = []
    for line in (ROOT / flist).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if not words:
            continue
        if words[0] == "-f" and len(words) > 1 and words[1] not in seen:
            seen.add(words[1])
            sources += list_sources(words[1], seen)
        elif words[0].startswith("+incdir+"):
            for folder in words[0][len("+incdir+"):].split("+"):
                if folder:
                    sources += sorted((ROOT / folder).glob("*.svh"))
        elif words[0].startswith("dv/"):
            sources.append(ROOT / words[0])
    return sources


def random_stimulus(args):
    """Whether a test draws random stimulus from its seed, and the file that shows it."""
    script = args[0]
    if script.endswith(".py"):
        files, pattern = [ROOT / script], PYTHON_RANDOM
    else:
        files, pattern = list_sources(script), RANDOM_CALLS
    for path in files:
        if path.exists() and pattern.search(path.read_text(errors="replace")):
            return True, str(path.relative_to(ROOT))
    return False, "no random call in " + (script if script.endswith(".py") else "its testbench")


def derived_seeds(seed, count, first=1):
    """Seeds of a seed sweep, reproducible from the listed seed: k = first to count."""
    return [SEED_STRIDE * int(seed) + k for k in range(first, count + 1)]


RUNNER_TIME = re.compile(r"^# runner: .*\(([0-9.]+) s\)\s*$")


def past_times(logdir):
    """Longest time each test took in the runner's logs of a folder, by test name."""
    times = {}
    for log in Path(logdir).glob("*.log"):
        name = log.name.split(".s", 1)[0] if ".s" in log.name else log.stem
        try:
            lines = log.read_text(errors="replace").splitlines()
        except OSError:
            continue
        for line in lines[-3:]:
            match = RUNNER_TIME.match(line)
            if match:
                times[name] = max(times.get(name, 0.0), float(match.group(1)))
    return times


running = set()  # process groups of running simulations, ended on interrupt
running_lock = threading.Lock()
stopping = threading.Event()  # set by SIGTERM: start no further run
NOT_STARTED = "not started"


def command(args, sim):
    """The simulator command, or the interpreter for a Python test (a filelist ending in .py)."""
    script, _top, seed, *extra = args
    if script.endswith(".py"):
        return [sys.executable, str(ROOT / script), "--seed", seed] + extra
    return sim + args


def run_one(name, args, sim, timeout, logdir, logname=None, pattern=None):
    """Run one test; return (passed, reason, seconds, unknown).

    With the PATTERN of a known-failing entry, unknown says why a failure is not
    the listed one (None when it is); without one it is None.
    """
    if stopping.is_set():
        return False, NOT_STARTED, 0.0, None
    log = logdir / f"{logname or name}.log"
    cmd = command(args, sim)
    start = time.monotonic()
    with open(log, "w") as out:
        out.write(f"# test {name}\n# command: {shlex.join(cmd)}\n")
        out.flush()
        body_at = out.tell()
        try:
            proc = subprocess.Popen(cmd, cwd=ROOT, stdin=subprocess.DEVNULL, stdout=out,
                                    stderr=subprocess.STDOUT, start_new_session=True)
        except OSError as err:
            out.write(f"# runner: cannot start the simulator: {err}\n")
            return False, f"cannot start {cmd[0]}: {err.strerror}", 0.0, "it did not start"
        with running_lock:
            running.add(proc.pid)
        try:
            rc, timed_out = proc.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            rc, timed_out = proc.wait(), True
        finally:
            with running_lock:
                running.discard(proc.pid)
    secs = time.monotonic() - start
    with open(log, errors="replace") as f:
        f.seek(body_at)
        lines = f.read().splitlines()
    exits = SCRIPT_EXITS if args[0].endswith(".py") else SIM_EXITS
    reasons, unknown = verdict(lines, rc, timed_out, pattern, exits, f"timeout after {timeout:g} s")
    with open(log, "a") as out:
        out.write(f"# runner: {'PASS' if not reasons else 'FAIL: ' + '; '.join(reasons)}"
                  f" ({secs:.1f} s)\n")
    return not reasons, "; ".join(reasons), secs, unknown


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("names", nargs="*", help="run only these tests")
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1,
                    help="tests run at once (default: number of CPUs)")
    ap.add_argument("--timeout", type=float, default=900, help="seconds a test (default 900)")
    ap.add_argument("--sim", default="tools/sim",
                    help="simulation command, given: filelist top seed extra... (default tools/sim)")
    ap.add_argument("--list", default="dv/tests/tests.list", type=Path)
    ap.add_argument("--known", default="dv/tests/known_failing.list", type=Path)
    ap.add_argument("--logdir", default="build/test", type=Path)
    ap.add_argument("--seeds", type=int, default=0,
                    help="run each test with random stimulus at this many derived seeds")
    ap.add_argument("--seed-first", type=int, default=1, metavar="K",
                    help="first derived seed of the sweep, k = K to --seeds (default 1)")
    ap.add_argument("--times", type=Path,
                    help="folder of earlier logs that orders each round longest first"
                         " (default the log folder)")
    opt = ap.parse_args()
    if opt.seeds > 0 and not 1 <= opt.seed_first <= opt.seeds:
        sys.exit(f"--seed-first {opt.seed_first} is outside 1 to --seeds {opt.seeds}")

    tests = load_tests(ROOT / opt.list)
    known = read_known(ROOT / opt.known)
    if opt.names:
        unknown = set(opt.names) - {name for name, _ in tests}
        if unknown:
            sys.exit(f"not in {opt.list}: {' '.join(sorted(unknown))}")
        tests = [t for t in tests if t[0] in opt.names]
    if not tests:
        sys.exit(f"no tests in {opt.list}")

    # Expand a seed sweep: every random test once per derived seed, seed by seed
    runs = [(name, args, name) for name, args in tests]
    if opt.seeds > 0:
        swept = []
        for name, args in tests:
            random, why = random_stimulus(args)
            if random:
                swept.append((name, args))
            else:
                print(f"run_tests: {name} skipped, fixed stimulus ({why})", flush=True)
        # Order each round longest first to avoid a long tail
        times = past_times(ROOT / (opt.times or opt.logdir))
        swept.sort(key=lambda test: -times.get(test[0], float("inf")))
        runs = []
        for k in range(opt.seeds - opt.seed_first + 1):
            for name, args in swept:
                seed = derived_seeds(args[2], opt.seeds, opt.seed_first)[k]
                runs.append((name, [args[0], args[1], str(seed)] + args[3:], f"{name}.s{seed}"))
        if not runs:
            sys.exit(f"no test with random stimulus in {opt.list}")
        print(f"run_tests: seeds k = {opt.seed_first} to {opt.seeds}, each round longest first"
              f" ({len(times)} test time(s) from {opt.times or opt.logdir}/)", flush=True)

    sim = shlex.split(opt.sim)
    if not os.path.isabs(sim[0]) and "/" in sim[0]:
        sim[0] = str(ROOT / sim[0])
    logdir = ROOT / opt.logdir
    logdir.mkdir(parents=True, exist_ok=True)
    jobs = max(1, opt.jobs)
    print(f"run_tests: {len(runs)} run(s) of {len(tests)} test(s), {jobs} at a time,"
          f" logs in {opt.logdir}/", flush=True)

    passed = failed = known_failing = 0
    failures, not_started = [], []
    signal.signal(signal.SIGTERM, lambda _sig, _frame: stopping.set())
    signal.signal(signal.SIGINT, signal.default_int_handler)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=jobs)
    try:
        futures = {pool.submit(run_one, name, args, sim, opt.timeout, logdir, logname,
                               known[name][0] if name in known else None): (name, args, logname)
                   for name, args, logname in runs}
        for fut in concurrent.futures.as_completed(futures):
            name, args, logname = futures[fut]
            ok, reason, secs, unknown = fut.result()
            label = f"{name} seed {args[2]}" if opt.seeds > 0 else name
            if reason == NOT_STARTED:
                not_started.append(label)
                continue
            if ok:
                passed += 1
                status = "PASS"
                note = f"  (listed as known failing: {known[name][1]}; it passes now)" if name in known else ""
            elif name in known and unknown is None:
                known_failing += 1
                status, note = "KNOWN-FAIL", f"  ({reason}; known: {known[name][1]})"
                failures.append((status, name, args[2], reason, logname))
            else:
                failed += 1
                status, note = "FAIL", f"  ({reason}) see {opt.logdir}/{logname}.log"
                failures.append((status, name, args[2], reason, logname))
            print(f"{status:<10} {label:<40} {secs:7.1f} s{note}", flush=True)
    except KeyboardInterrupt:
        pool.shutdown(wait=False, cancel_futures=True)
        with running_lock:
            for pid in running:
                try:
                    os.killpg(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
        raise
    pool.shutdown()

    # Repeat every failure of a sweep with its seed and the first failing line
    if opt.seeds > 0 and failures:
        print("seed failures:")
        for status, name, seed, reason, logname in sorted(failures, key=lambda f: (f[1], int(f[2]))):
            print(f"  {status:<10} {name} seed {seed}: {reason}: {first_failure(logdir / (logname + '.log'))}")
            print(f"             rerun: {shlex.join(command(runs_args(runs, logname), sim))}")

    if known_failing:
        print(f"known failing: {known_failing} (listed in {opt.known})")
    if not_started:
        print(f"stopped: {len(not_started)} run(s) not started:")
        for label in not_started:
            print(f"  {label}")
    print(f"test: {passed} passed, {failed} failed"
          + (f", {len(not_started)} not started" if not_started else ""))
    return 1 if failed or not_started else 0


def runs_args(runs, logname):
    return next(args for _, args, label in runs if label == logname)


def first_failure(log):
    """First line of a log that names a failure, or a note that none does."""
    with open(log, errors="replace") as f:
        for line in f:
            if not line.startswith("#") and any(word in line for word in BAD_WORDS):
                return line.strip()[:200]
    return "no failure line in the log"


if __name__ == "__main__":
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        sys.exit("run_tests: interrupted")
