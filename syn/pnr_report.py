#!/usr/bin/env python3
"""Figures of finished layouts.

    syn/pnr_report.py UNIT_DIR...

Each UNIT_DIR is build/.../pnr/UNIT, as make pnr leaves it.
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold"]
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"


class ReportError(Exception):
    pass


def sections(path):
    """Split a report at its '## name' lines into 'key value' pairs."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    found, current = {}, None
    for num, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if line.startswith("## "):
            current = line[3:].strip()
            found[current] = {}
            continue
        match = re.fullmatch(rf"(\w+) ({NUMBER})", line.strip())
        if current is None or not match:
            raise ReportError(f"{path}:{num}: cannot read '{line}'")
        found[current][match.group(1)] = float(match.group(2))
    return found


def value(found, section, key, path):
    if section not in found:
        raise ReportError(f"{path}: section '## {section}' is missing")
    if key not in found[section]:
        raise ReportError(f"{path}: section '## {section}' has no line '{key} NUMBER'")
    return found[section][key]


def drc_count(reports, logs):
    """Violations left by the router, by its report and by its metrics."""
    path = reports / "5_route_drc.rpt"
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    listed = 0
    for num, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            listed += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{num}: cannot read '{line}'")
    metrics = logs / "5_2_route.json"
    if not metrics.is_file():
        raise ReportError(f"missing report {metrics}")
    try:
        count = json.loads(metrics.read_text())["detailedroute__route__drc_errors"]
    except (ValueError, KeyError) as error:
        raise ReportError(f"{metrics}: no readable drc_errors metric ({error})")
    if not isinstance(count, int) or count != listed:
        raise ReportError(f"{metrics}: {count} violations, but {path} lists {listed}")
    return count


def plain_lines(path):
    """'key value' lines of a report without sections."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    found = {}
    for num, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(rf"(\w+) ({NUMBER})", line.strip())
        if not match:
            raise ReportError(f"{path}:{num}: cannot read '{line}'")
        found[match.group(1)] = float(match.group(2))
    return found


def port_directions(path):
    """Signal ports of a DEF file and their directions."""
    if not path.is_file():
        raise ReportError(f"missing layout {path}")
    ports, inside = {}, False
    with open(path) as handle:
        for num, line in enumerate(handle, 1):
            if line.startswith("PINS "):
                inside = True
            elif line.startswith("END PINS"):
                break
            elif inside and line.lstrip().startswith("- "):
                match = re.match(r"\s*- (\S+) \+ NET \S+ .*\+ DIRECTION (\w+) \+ USE (\w+)", line)
                if not match:
                    raise ReportError(f"{path}:{num}: cannot read '{line.strip()}'")
                if match.group(3) not in ("POWER", "GROUND"):
                    ports[match.group(1)] = match.group(2)
    if not ports:
        raise ReportError(f"{path}: no signal port in its PINS section")
    return ports


def port_delays(path):
    """Clock ports, and the min and max port delays of a written SDC file."""
    if not path.is_file():
        raise ReportError(f"missing constraints {path}")
    clocks, delays = set(), {}
    for num, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0] not in ("create_clock", "set_input_delay", "set_output_delay"):
            continue
        match = re.search(r"\[get_ports (\{[^}]*\}|[^\s\]]+)\]$", line.strip())
        if not match:
            raise ReportError(f"{path}:{num}: cannot read '{line}'")
        names = match.group(1).strip("{}").split()
        if words[0] == "create_clock":
            clocks.update(names)
            continue
        sides = [side for side in ("min", "max") if f"-{side}" in words] or ["min", "max"]
        for name in names:
            for side in sides:
                delays.setdefault((words[0], name), set()).add(side)
    return clocks, delays


def unconstrained_ports(results):
    """Ports without both a min and a max delay, the clock port aside."""
    ports = port_directions(results / "6_final.def")
    clocks, delays = port_delays(results / "6_final.sdc")
    missing = []
    for name, direction in sorted(ports.items()):
        if name in clocks:
            continue
        command = {"INPUT": "set_input_delay", "OUTPUT": "set_output_delay"}.get(direction)
        if command is None or delays.get((command, name), set()) != {"min", "max"}:
            missing.append(name)
    return len(ports), missing


def read_unit(unit_dir):
    unit = unit_dir.name
    design = f"spt_pnr_{unit}"
    reports = unit_dir / "flow" / "reports" / "asap7" / design / "base"
    logs = unit_dir / "flow" / "logs" / "asap7" / design / "base"
    result = {"unit": unit}

    path = reports / "6_corners.rpt"
    found = sections(path)
    for corner in CORNERS:
        for check in CHECKS:
            for key in ["wns", "tns", "worst_slack"]:
                result[f"{check} {corner} {key}"] = value(found, f"{check} {corner}", key, path)
    for key in ["cell_area", "core_area", "utilization"]:
        result[key] = value(found, "area", key, path)
    result["unrouted"] = int(value(found, "routing", "unrouted_nets", path))

    result["drc"] = drc_count(reports, logs)

    path = unit_dir / "runtime.rpt"
    run = plain_lines(path)
    if "seconds" not in run:
        raise ReportError(f"{path}: no line 'seconds NUMBER'")
    result["seconds"] = int(run["seconds"])

    results = unit_dir / "flow" / "results" / "asap7" / design / "base"
    result["ports"], result["open_ports"] = unconstrained_ports(results)

    netlist = results / "6_final.v"
    if not netlist.is_file():
        raise ReportError(f"missing routed netlist {netlist}")
    result["netlist"] = netlist
    return result


def misses(result):
    found = []
    for corner in CORNERS:
        for check in CHECKS:
            slack = result[f"{check} {corner} worst_slack"]
            if slack < 0 or result[f"{check} {corner} tns"] < 0:
                found.append(f"{check} at {corner} ({slack:.1f} ps)")
    if result["unrouted"]:
        found.append(f"{result['unrouted']} unrouted nets")
    if result["drc"]:
        found.append(f"{result['drc']} router DRC violations")
    if result["open_ports"]:
        found.append(f"{len(result['open_ports'])} ports without a min and a max delay "
                     f"(first {result['open_ports'][0]})")
    return found


def main():
    if len(sys.argv) < 2:
        print(__doc__.strip(), file=sys.stderr)
        sys.exit(2)
    results = []
    for name in sys.argv[1:]:
        print(f"pnr_report: reading {name}", flush=True)
        try:
            results.append(read_unit(Path(name)))
        except ReportError as error:
            print(f"pnr_report: ERROR: {error}", file=sys.stderr)
            sys.exit(1)

    # Print the table
    head = ["unit"]
    for corner in CORNERS:
        head += [f"setup WNS {corner}", f"setup TNS {corner}", f"hold WNS {corner}",
                 f"hold TNS {corner}"]
    head += ["area um2", "util", "unrouted", "DRC", "open ports", "time s"]
    rows = []
    for result in results:
        row = [result["unit"]]
        for corner in CORNERS:
            for check in CHECKS:
                row += [f"{result[f'{check} {corner} wns']:.1f}",
                        f"{result[f'{check} {corner} tns']:.1f}"]
        row += [f"{result['cell_area']:.0f}", f"{100 * result['utilization']:.1f}%",
                str(result["unrouted"]), str(result["drc"]),
                f"{len(result['open_ports'])}/{result['ports']}", str(result["seconds"])]
        rows.append(row)
    widths = [max(len(row[i]) for row in [head] + rows) for i in range(len(head))]
    print("Times in ps; WNS and TNS are 0 where every path meets.")
    for row in [head] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))

    # Judge each layout
    failed = False
    for result in results:
        found = misses(result)
        worst = ", ".join(
            f"{check} {min(result[f'{check} {c} worst_slack'] for c in CORNERS):.1f} ps"
            for check in CHECKS)
        print(f"{result['unit']}: {'FAIL: ' + ', '.join(found) if found else 'pass'}; "
              f"worst slack {worst}; routed netlist {result['netlist']}")
        failed = failed or bool(found)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
