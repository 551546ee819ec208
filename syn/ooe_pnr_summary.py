#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

COLUMNS = [
    ("unit", 16), ("parameters", 24), ("die um", 13), ("cells", 7), ("target", 6), ("util", 5),
    ("setup WC", 9), ("setup BC", 9), ("hold WC", 8), ("hold BC", 8),
    ("drc", 4), ("unrouted", 8), ("result", 6),
]


class MissingFigure(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise MissingFigure(f"no {path}")
    return path.read_text(errors="replace")


def read_fields(path):
    fields = {}
    for line in read_text(path).splitlines():
        words = line.split(maxsplit=1)
        if words:
            fields[words[0]] = words[1].strip() if len(words) > 1 else ""
    return fields


def field(fields, name, path):
    if name not in fields:
        raise MissingFigure(f"no {name} in {path}")
    return fields[name]


# SIGN-OFF REPORT
# Each check line is name, value and pass or FAIL.
def read_signoff(path):
    checks = {}
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) == 3 and words[2] in ("pass", "FAIL"):
            checks[words[0]] = (words[1], words[2])
    names = ["unrouted_nets", "router_drc_violations", "setup_slack_ps_WC",
             "setup_slack_ps_BC", "hold_slack_ps_WC", "hold_slack_ps_BC"]
    for name in names:
        if name not in checks:
            raise MissingFigure(f"no {name} in {path}")
    return checks


# CELL COUNT
# The flow's cell-usage table in the final report log. Fill and tap cells are
# left out, so the count compares with the synthesized netlist.
def read_cells(path):
    text = read_text(path)
    start = text.rfind("Cell type report")
    if start < 0:
        raise MissingFigure(f"no cell type report in {path}")
    total = None
    physical = 0
    for line in text[start:].splitlines()[1:]:
        match = re.match(r"\s+(.*?)\s+(\d+)\s+[\d.]+\s*$", line)
        if not match:
            break
        name, count = match.group(1), int(match.group(2))
        if name == "Total":
            total = count
        elif name in ("Fill cell", "Tap cell"):
            physical += count
    if total is None:
        raise MissingFigure(f"no total in the cell type report of {path}")
    return total - physical


# DIE SIZE
def read_die(path):
    if not path.is_file():
        raise MissingFigure(f"no {path}")
    units = None
    with open(path, errors="replace") as channel:
        for line in channel:
            match = re.match(r"UNITS DISTANCE MICRONS (\d+)", line)
            if match:
                units = int(match.group(1))
            match = re.match(r"DIEAREA \( (-?\d+) (-?\d+) \) \( (-?\d+) (-?\d+) \)", line)
            if match and units:
                x0, y0, x1, y1 = (int(value) for value in match.groups())
                return f"{(x1 - x0) / units:.1f} x {(y1 - y0) / units:.1f}"
            if line.startswith("COMPONENTS"):
                break
    raise MissingFigure(f"no die area in {path}")


def summarize(build, name):
    folder = build / name
    unit_file = folder / "pnr_unit.txt"
    unit = read_fields(unit_file)
    variant = field(unit, "variant", unit_file)
    logs = folder / "logs" / "asap7" / name / variant
    results = folder / "results" / "asap7" / name / variant

    checks = read_signoff(folder / "signoff.rpt")
    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(read_text(metrics_path))
    except json.JSONDecodeError as error:
        raise MissingFigure(f"{metrics_path} does not parse ({error})")
    if "finish__design__instance__utilization" not in metrics:
        raise MissingFigure(f"no utilization in {metrics_path}")

    target = field(unit, "core_utilization", unit_file) + "%"

    passed = all(result == "pass" for _, result in checks.values())
    row = [
        field(unit, "unit", unit_file),
        field(unit, "parameters", unit_file),
        read_die(results / "6_final.def"),
        f"{read_cells(logs / '6_report.log'):,}",
        target,
        f"{100 * metrics['finish__design__instance__utilization']:.0f}%",
        checks["setup_slack_ps_WC"][0],
        checks["setup_slack_ps_BC"][0],
        checks["hold_slack_ps_WC"][0],
        checks["hold_slack_ps_BC"][0],
        checks["router_drc_violations"][0],
        checks["unrouted_nets"][0],
        "pass" if passed else "FAIL",
    ]
    return row, passed


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: ooe_pnr_summary.py BUILD_DIR FOLDER...")
    build = Path(sys.argv[1])
    print(" ".join(f"{title:<{width}}" for title, width in COLUMNS).rstrip())
    status = 0
    for name in sys.argv[2:]:
        try:
            row, passed = summarize(build, name)
        except MissingFigure as error:
            row = [name] + ["-"] * (len(COLUMNS) - 2) + ["NO REPORT"]
            print(f"{name}: {error}", file=sys.stderr)
            passed = False
        if not passed:
            status = 1
        print(" ".join(f"{value:<{width}}" for value, (_, width) in zip(row, COLUMNS)).rstrip())
    return status


if __name__ == "__main__":
    sys.exit(main())
