#!/usr/bin/env python3
"""Draw the mutant table."""
import argparse
import hashlib
import os
import re
import subprocess
import sys
from pathlib import Path

from run import BLOCKS, find_line, squeeze

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
SEED = "sampit-bb mutants 1"
BLOCK = "track"
PER_CLASS = 15
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "status"]
HEADER = [
    "# Mutants: deliberate test bugs. Each row is applied only to a copy of the RTL",
    "# (build/mutants/<id>/rtl) by dv/mutants/run.py, never to rtl/ itself.",
    "# Rows are only ever added by dv/mutants/draw.py; a row leaves only when it does",
    "# not build or its line is gone, and is then listed below as left.",
]
ACQ_HEADER = [
    "# Mutants of the acquisition engine: deliberate test bugs. Each row is applied only",
    "# to a copy of the RTL (build/acq_mutants/<id>/rtl) by dv/mutants/run.py --block acq,",
    "# never to rtl/ itself. Rows are only ever added by dv/mutants/draw.py --block acq;",
    "# a row leaves only when it does not build or its line is gone, and is then listed",
    "# below as left.",
]

# Units in draw order, with the files of each
UNITS = [
    ("smp", r"spt_smp\.sv"),
    ("sch", r"spt_sch(_\w+)?\.sv"),
    ("rep", r"spt_rep(_\w+)?\.sv"),
    ("cor", r"spt_cor(_\w+)?\.sv"),
    ("engine", r"spt_(engine|smp_buf)\.sv"),
    ("lp", r"spt_lp(_\w+)?\.sv"),
    ("mon", r"spt_mon(_(?!if\b)\w+)?\.sv"),
    ("meas", r"spt_meas\.sv"),
    ("reg", r"spt_reg(_\w+)?\.sv"),
    ("top", r"spt_top\.sv"),
]

# Test picked for a line: the first rule of its unit whose pattern occurs in the line
ENGINE_TESTS = [(r"sat\b|sat_|spt_cor_acc", "eng_saturation"),
                (r"parity|poison|_err", "eng_parity"),
                (r"\bsec_|_sec\b|secondary", "eng_secondary"),
                (r"upd", "eng_update_apply"),
                (r"pend|switch|gen_|_gen\b|cfg", "eng_config_switch"),
                (r"overrun", "eng_overrun"),
                (r"epoch|marker|meas", "eng_epoch_edges"),
                (r"", "eng_eight_channels")]
TESTS = {
    "smp": [(r"count_wr|count_wdata", "top_regs"), (r"", "top_bpsk1_track")],
    "sch": ENGINE_TESTS,
    "rep": ENGINE_TESTS,
    "cor": ENGINE_TESTS,
    "engine": ENGINE_TESTS,
    "lp": [(r"", "lp_closed_loop")],
    "mon": [(r"", "lp_closed_loop")],
    "meas": [(r"tready|tvalid|outq|loss|drop", "top_record_loss"), (r"", "top_dump_edges")],
    "reg": [(r"", "top_regs")],
    "top": [(r"", "top_regs")],
}

# Acquisition engine units in draw order
ACQ_UNITS = [
    ("in", r"spt_acq_in(_\w+)?\.sv"),
    ("code", r"spt_acq_code\.sv"),
    ("seq", r"spt_acq_seq(_\w+)?\.sv"),
    ("fft", r"spt_acq_(fft(_\w+)?|delay)\.sv"),
    ("mul", r"spt_acq_mul\.sv"),
    ("acc", r"spt_acq_acc(_\w+)?\.sv"),
    ("res", r"spt_acq_res\.sv"),
    ("reg", r"spt_acq_reg(_\w+)?\.sv"),
    ("top", r"spt_acq_top\.sv"),
]

# Acquisition tests by keyword. Register reads and writes go to the register test, and the FFT
# runs on its own bench in the form that uses the line.
ACQ_KEYWORDS = [(r"sat\b|sat_|_sat|saturat", "acq_saturation"),
                (r"parity|poison|_err\b|err_", "acq_parity"),
                (r"abort|cancel", "acq_abort"),
                (r"captur|\brate|_rate|pwr|power", "acq_capture"),
                (r"credit|stream|tready", "acq_backpressure"),
                (r"queue|refuse", "acq_queue"),
                (r"drift|offset", "acq_drift"),
                (r"excl|peak|second", "acq_peak_edges")]
ACQ_TESTS = {
    "in": ACQ_KEYWORDS + [(r"", "acq_random")],
    "code": ACQ_KEYWORDS + [(r"", "acq_search_padded")],
    "seq": ACQ_KEYWORDS + [(r"", "acq_search_padded")],
    "fft": [(r"sat\b|sat_|_sat|saturat", "acq_fft_saturation_{form}"), (r"", "acq_fft_random_{form}")],
    "mul": ACQ_KEYWORDS + [(r"", "acq_random")],
    "acc": ACQ_KEYWORDS + [(r"", "acq_random")],
    "res": ACQ_KEYWORDS + [(r"", "acq_random")],
    "reg": [(r"rdata|wdata|rresp|bresp", "acq_regs")] + ACQ_KEYWORDS + [(r"", "acq_regs")],
    "top": ACQ_KEYWORDS + [(r"", "acq_random")],
}

# Candidate files, units, tests and table of each block
BLOCK_DRAW = {
    "track": dict(folder="rtl", glob="spt_*.sv", units=UNITS, tests=TESTS, header=HEADER, key="lines"),
    "acq": dict(folder="rtl/acq", glob="spt_acq_*.sv", units=ACQ_UNITS, tests=ACQ_TESTS, header=ACQ_HEADER,
                key="acq lines"),
}

# Control: a condition, a reset branch, a boolean value, a target named by one of these
# words, or a moved signal whose name ends in one
CONTROL_WORDS = set("""state valid ready en enable count cnt ptr busy done pend armed arm full empty
    req request ack grant start stop last first sel take flag wrap fire hit kill load push pop
    primed err error overrun switch switched use irq live lock run running cancel write read wait""".split())
DECL = re.compile(r"^(logic|wire|reg|bit|byte|int|integer|longint|localparam|parameter|typedef|"
                  r"input|output|inout|genvar|struct|enum|function|task|module|import|\w+_[te]\s+\w)\b")
BOOLEAN = re.compile(r"==|!=|&&|\|\||(?<![<>=-])[<>](?![<>])")
OPERATORS = ["eq_ne", "relation", "and_or", "plus_minus", "invert", "constant", "drop_term",
             "swap_branch", "stuck_zero"]


def depth_map(text):
    """Bracket depth (all kinds) and index depth ([] only) at each character."""
    depth, index, d, i = [], [], 0, 0
    for c in text:
        if c in "([{":
            d += 1
            i += c == "["
        depth.append(d)
        index.append(i)
        if c in ")]}":
            d -= 1
            i -= c == "]"
    return depth, index


def spans(code):
    """Expression spans of a statement line, [(start, text, kind)] with kind cond or value, or None."""
    m = re.match(r"^(?:end\s+)?(?:else\s+)?(?:[\w']+\s*:(?!:)\s*)?", code)
    at = m.end()
    if re.match(r"(for|while|case|default|foreach)\b", code[at:]):
        return None
    out = []
    if re.match(r"if\s*\(", code[at:]):
        open_at = code.index("(", at)
        depth, _ = depth_map(code)
        close = next((k for k in range(open_at, len(code)) if code[k] == ")" and depth[k] == depth[open_at]), None)
        if close is None:
            return None
        if "rst_n" not in code[open_at:close]:
            out.append((open_at + 1, code[open_at + 1:close], "cond"))
        at = close + 1
        if code[at:].strip() in ("", "begin"):
            return out or None
        at += len(code[at:]) - len(code[at:].lstrip())
    rest = code[at:]
    a = re.match(r"^((?:assign\s+)?[\w.\[\]:+\-' {},]+?\s*(?:<=|=)\s*)(.+);$", rest) or \
        re.match(r"^(return\s+)(.+);$", rest)
    if not a or rest.count("(") != rest.count(")"):
        return None
    out.append((at + a.end(1), a.group(2), "value"))
    return out


def find_ops(text, pattern, skip_index=True):
    depth, index = depth_map(text)
    return [m for m in re.finditer(pattern, text) if not (skip_index and index[m.start()])]


def operand_before(text, k):
    return re.search(r"[\w)\]}']\s*$", text[:k]) is not None


def mutate_span(op, text, kind, lhs):
    """New text of one expression span under op, or None if op does not apply."""
    if op == "eq_ne":
        for m in find_ops(text, r"(?<![=!<>])(==|!=)(?!=)"):
            return text[:m.start()] + ("!=" if m.group() == "==" else "==") + text[m.end():]
    if op == "relation":
        for m in find_ops(text, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])"):
            new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m.group()]
            return text[:m.start()] + new + text[m.end():]
    if op == "and_or":
        for m in find_ops(text, r"&&|\|\|"):
            return text[:m.start()] + ("||" if m.group() == "&&" else "&&") + text[m.end():]
    if op == "plus_minus":
        for m in find_ops(text, r"(?<![+\-])[+\-](?![+\-:=])"):
            left = re.search(r"([\w']+|[)\]}])\s*$", text[:m.start()])
            right = re.match(r"\s*([\w']+)", text[m.end():])
            if not left or (left.group(1)[0].isupper() and right and not re.search(r"[a-z]", right.group(1))):
                continue
            return text[:m.start()] + ("-" if m.group() == "+" else "+") + text[m.end():]
    if op == "invert":
        if kind == "cond" or BOOLEAN.search(text) or text.lstrip().startswith("!"):
            return f"!({text})"
    if op == "constant":
        for m in find_ops(text, r"(?<![\w'$.])(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w'$.])'([01])(?!\w)"):
            if m.group(4):
                return text[:m.start()] + ("'1" if m.group(4) == "0" else "'0") + text[m.end():]
            width, base = int(m.group(1)), m.group(2)
            value = int(m.group(3).replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])
            value = value + 1 if value + 1 < 1 << width else value - 1
            digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
            return text[:m.start()] + f"{width}'{base}{digits}" + text[m.end():]
    if op == "drop_term":
        depth, _ = depth_map(text)
        hits = [m for m in re.finditer(r"\|\||&&|(?<![&|])[&|^](?![&|=])|(?<![+\-])[+\-](?![+\-:=])", text)
                if depth[m.start()] == 0 and text[m.start()] not in "([{" and operand_before(text, m.start())]
        if hits and "?" not in text[hits[-1].start():]:
            return text[:hits[-1].start()].rstrip()
    if op == "swap_branch":
        depth, _ = depth_map(text)
        q = next((k for k, c in enumerate(text) if c == "?" and depth[k] == 0), None)
        if q is not None:
            nest, colon = 0, None
            for k in range(q + 1, len(text)):
                if depth[k] != depth[q]:
                    continue
                if text[k] == "?":
                    nest += 1
                elif text[k] == ":" and nest:
                    nest -= 1
                elif text[k] == ":":
                    colon = k
                    break
            if colon is not None:
                a, b = text[q + 1:colon].strip(), text[colon + 1:].strip()
                if a != b:
                    return f"{text[:q + 1]} {b} : {a}"
    if op == "stuck_zero":
        if kind == "value" and re.search(r"(?<![\w'])[a-z_]\w*", text) and "state" not in lhs:
            return "'0"
    return None


def mutate(code, op):
    """New text of a statement line under op, or None."""
    found = spans(code)
    if not found:
        return None
    lhs = code.split("<=")[0].split("=")[0]
    for start, text, kind in found:
        new = mutate_span(op, text, kind, lhs)
        if new is not None and new != text:
            return code[:start] + new + code[start + len(text):]
    return None


def candidates():
    """Statement lines of the units: (file, line number, unit, class, text)."""
    out = []
    for path in sorted((ROOT / BLOCK_DRAW[BLOCK]["folder"]).glob(BLOCK_DRAW[BLOCK]["glob"])):
        unit = next((u for u, pattern in UNITS if re.fullmatch(pattern, path.name)), None)
        if unit is None or re.search(r"_(pkg|if)\.sv$", path.name):
            continue
        header, reset_depth, depth = False, None, 0
        for num, raw in enumerate(path.read_text().splitlines(), 1):
            code = raw.split("//")[0].strip()
            if re.match(r"module\b", code):
                header = True
            if header:
                header = not code.endswith(");")
                continue
            depth -= len(re.findall(r"\bend\b", code))
            if reset_depth is not None and depth <= reset_depth:
                reset_depth = None
            if re.match(r"(end\s+)?(else\s+)?if\s*\(\s*!rst_n\b", code) and code.endswith("begin"):
                reset_depth = depth
            depth += len(re.findall(r"\bbegin\b", code))
            found = None if DECL.match(code) or code.startswith(".") else spans(code)
            if not found or re.match(r"(assign\s+)?unused", code):
                continue
            lhs = code.split("<=")[0].split("=")[0] if found[-1][2] == "value" else ""
            moved = re.fullmatch(r"[\w.\[\]]*?([a-z]+)(_q)?", found[-1][1])
            named = CONTROL_WORDS & (set(re.split(r"[^a-z]+", lhs.lower())) | {moved and moved.group(1)})
            boolean = BOOLEAN.search(found[-1][1]) or found[-1][1].lstrip().startswith("!")
            in_reset = reset_depth is not None or "rst_n" in code
            control = found[0][2] == "cond" or in_reset or named or boolean
            out.append((path.relative_to(ROOT).as_posix(), num, unit,
                        "control" if control else "datapath", raw.strip()))
    return out


def random_source(key):
    """Path of a fixed byte stream made from the seed and key, for shuf."""
    path = ROOT / "build" / "mutants" / "random" / hashlib.sha256(key.encode()).hexdigest()[:16]
    if not path.exists():
        path.parent.mkdir(parents=True, exist_ok=True)
        blocks = (hashlib.sha256(f"{SEED}/{key}/{n}".encode()).digest() for n in range(4096))
        path.write_bytes(b"".join(blocks))
    return path


def shuffled(items, key):
    text = "".join(f"{item}\n" for item in items)
    done = subprocess.run(["shuf", f"--random-source={random_source(key)}"], input=text,
                          capture_output=True, text=True, check=True)
    return done.stdout.splitlines()


def inverse_lines(path):
    """Numbers of the lines inside an if (INVERSE) branch, which only the inverse form uses."""
    found, depth, start = set(), 0, None
    for num, raw in enumerate(path.read_text().splitlines(), 1):
        code = raw.split("//")[0].strip()
        depth -= len(re.findall(r"\bend\b", code))
        if start is not None and depth <= start:
            start = None
        if start is not None:
            found.add(num)
        if re.match(r"(end\s+)?(else\s+)?if\s*\(\s*INVERSE\s*\)", code) and re.search(r"\bbegin\b", code):
            start = depth
        depth += len(re.findall(r"\bbegin\b", code))
    return found


def pick_test(unit, file, text, num=0):
    test = next(test for pattern, test in TESTS[unit] if re.search(pattern, f"{file} {text}"))
    form = "inv" if num in inverse_lines(ROOT / file) else "fwd"
    return test.format(form=form)


def changed_lines(since):
    """(file, line number) of every line of rtl/ added or changed between commit since and HEAD."""
    done = subprocess.run(["git", "diff", "-U0", since, "HEAD", "--", "rtl/"], cwd=ROOT,
                          capture_output=True, text=True, check=True)
    found, path = set(), None
    for line in done.stdout.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        hunk = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and path:
            start, count = int(hunk.group(1)), int(hunk.group(2) or "1")
            found.update((path, n) for n in range(start, start + count))
    return found


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--dry-run", action="store_true", help="print the new rows, leave the table")
    ap.add_argument("--add", type=int, default=0,
                    help="rows to draw beyond the table's share, half in control logic")
    ap.add_argument("--since", help="with --add, draw only from lines of rtl/ changed since this commit")
    ap.add_argument("--block", choices=sorted(BLOCK_DRAW), default="track",
                    help="track: tracking baseband, mutants.tsv; acq: acquisition engine, acq_mutants.tsv")
    opt = ap.parse_args()
    global BLOCK, TABLE, UNITS, TESTS
    BLOCK = opt.block
    TABLE = TABLE.parent / BLOCKS[BLOCK]["table"]
    UNITS, TESTS = BLOCK_DRAW[BLOCK]["units"], BLOCK_DRAW[BLOCK]["tests"]
    prefix = BLOCKS[BLOCK]["prefix"]
    print(f"draw: block {BLOCK}, table {TABLE.relative_to(ROOT)}")

    # Read the rows already drawn
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    left = [line for line in TABLE.read_text().splitlines() if line.startswith("# left: ")] if TABLE.exists() else []
    next_id = 1 + max([int(r["id"][1:]) for r in rows] + [int(line.split()[2][1:]) for line in left], default=0)

    # Drop the rows whose line is gone, or that did not build in the last run
    results = ROOT / os.environ.get("MUTANT_BUILD", BLOCKS[BLOCK]["build"]) / "results.tsv"
    failed = {line.split("\t")[0] for line in results.read_text().splitlines()
              if line.endswith("\tbuild error")} if results.exists() else set()
    kept = []
    for row in rows:
        path = ROOT / row["file"]
        gone = find_line(path.read_text().splitlines() if path.exists() else [], row)[0] is None
        reason = "line gone" if gone else "build error" if row["id"] in failed else None
        if reason:
            left.append(f"# left: {row['id']} {row['file']}:{row['line']} {reason}")
            print(f"draw: {row['id']} leaves the table ({reason})")
        else:
            kept.append(row)
    rows = kept
    # A drawn line counts as used where it was drawn and where it stands now
    used = {(r["file"], int(r["line"])) for r in rows}
    for row in rows:
        at = find_line((ROOT / row["file"]).read_text().splitlines(), row)[0]
        used.add((row["file"], at + 1))
    olds = {(r["file"], squeeze(r["old"])) for r in rows}

    # Shuffle every candidate once with the fixed seed
    found = candidates()
    by_key = {f"{f}:{n}": (f, n, u, c, t) for f, n, u, c, t in found}
    order = shuffled(sorted(by_key), BLOCK_DRAW[BLOCK]["key"])
    print(f"draw: {len(found)} candidate lines, shuffled by shuf with the fixed seed '{SEED}'"
          f" (the same RTL gives the same draw)")

    # Take lines unit by unit in turn until each class has its share, then the extra rows
    added = []
    draws = [(False, None, {c: PER_CLASS for c in ("control", "datapath")})]
    if opt.add:
        changed = changed_lines(opt.since) if opt.since else None
        if changed is not None:
            print(f"draw: {len(changed)} lines of rtl/ changed since {opt.since}")
        draws.append((True, changed, {"control": (opt.add + 1) // 2, "datapath": opt.add // 2}))
    for extra, changed, shares in draws:
        for cls in ("control", "datapath"):
            have = 0 if extra else sum(r["class"] == cls for r in rows)
            queues = {u: [by_key[k] for k in order if by_key[k][2] == u and by_key[k][3] == cls
                          and (changed is None or by_key[k][:2] in changed)]
                      for u, _ in UNITS}
            draw_class(cls, shares[cls], have, queues, used, olds, added, next_id, prefix)
            next_id = 1 + max([int(r["id"][1:]) for r in rows + added]
                              + [int(line.split()[2][1:]) for line in left], default=0)
    if sum(r["class"] == "control" for r in rows + added) < PER_CLASS or \
            sum(r["class"] == "datapath" for r in rows + added) < PER_CLASS:
        sys.exit("draw: not enough candidate lines for the table")

    # Append the new rows
    for row in added:
        print("\t".join(row[c] for c in COLUMNS))
    if opt.dry_run:
        return
    lines = (BLOCK_DRAW[BLOCK]["header"] + left + ["\t".join(COLUMNS)]
             + ["\t".join(r[c] for c in COLUMNS) for r in rows + added])
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"draw: {len(added)} row(s) added to {TABLE.relative_to(ROOT)}, {len(rows) + len(added)} in all")


def draw_class(cls, share, have, queues, used, olds, added, next_id, prefix):
    """Take lines of one class, one a unit in turn, until the class has its share."""
    while have < share and any(queues.values()):
        for unit, _ in UNITS:
            while queues[unit] and have < share:
                file, num, _, _, text = queues[unit].pop(0)
                if (file, num) in used or (file, squeeze(text)) in olds:
                    continue
                for op in shuffled(OPERATORS, f"{file}:{num}"):
                    new = mutate(text, op)
                    if new:
                        break
                else:
                    continue
                added.append(dict(id=f"{prefix}{next_id:03d}", file=file, line=str(num), unit=unit,
                                  **{"class": cls}, operator=op, old=text, new=new,
                                  test=pick_test(unit, file, text, num), status=""))
                used.add((file, num))
                olds.add((file, squeeze(text)))
                next_id += 1
                have += 1
                break


if __name__ == "__main__":
    main()
