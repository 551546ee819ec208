#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and
half from datapath logic, spread over the units (every unit with a file list, or
the units given with --units). Each line's fault is the first operator of
OPERATORS that applies to it. Rows already in the table are kept and their lines
are not drawn again, so a later draw only adds rows.
"""
import argparse
import csv
import os
import re
import hashlib
import subprocess
import sys
import tempfile

TABLE_FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]

# Fixed operator list, tried in order on each drawn line.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("land-to-lor", r"&&", "||"),
    ("lor-to-land", r"\|\|", "&&"),
    ("and-to-or", r"(?<![&|~^])&(?![&=])", "|"),
    ("or-to-and", r"(?<![&|~^])\|(?![|=])", "&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("lt-to-le", r"(?<![<=!>])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("drop-not", r"~(?=[A-Za-z_(])", ""),
    ("drop-lnot", r"!(?=[A-Za-z_(])", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|enable|_en\b|kill|flush|stall|busy|full|empty|grant|request|"
    r"select|inhibit|head|tail|count|pending|done|retire|commit|wait|hit|miss")

SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|"
                  r"wire\b|reg\b|integer\b|genvar\b|assert|cover|initial\b|for\b)")


def rtl_units(root):
    units = {}
    rtl = os.path.join(root, "rtl")
    for area in sorted(os.listdir(rtl)):
        flist = os.path.join(rtl, area, area + ".f")
        if not os.path.isfile(flist):
            continue
        with open(flist) as handle:
            files = [line.strip() for line in handle
                     if line.strip().endswith(".v") and not line.startswith("//")]
        units[area] = files
    return units


def candidates(root, units):
    """Candidate lines per unit, split into control and datapath logic."""
    pools = {}
    for area, files in units.items():
        control, data = [], []
        for path in files:
            with open(os.path.join(root, path)) as handle:
                for number, text in enumerate(handle, start=1):
                    code = text.split("//")[0]
                    if SKIP.match(code) or not code.strip():
                        continue
                    if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                        continue
                    entry = "%s\t%s\t%d" % (area, path, number)
                    (control if CONTROL_WORDS.search(code) else data).append(entry)
        pools[area] = (control, data)
    return pools


def quotas(pools, count):
    """Spread the draw over the units, the larger units taking the remainder."""
    areas = sorted(pools, key=lambda a: -(len(pools[a][0]) + len(pools[a][1])))
    share = {area: count // len(areas) for area in areas}
    for area in areas[:count - sum(share.values())]:
        share[area] += 1
    return share


def shuf(entries, count, seed):
    # shuf reads its randomness from a file, made here from a fixed seed string
    with tempfile.NamedTemporaryFile() as source:
        for block in range(8192):
            source.write(hashlib.sha256(("%s-%d" % (seed, block)).encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source.name],
                                input="\n".join(sorted(entries)) + "\n", capture_output=True,
                                text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return name, new_code + sep + comment
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="suncheon-ooe-mutants")
    parser.add_argument("--units", help="comma-separated units to draw from; every unit by default")
    parser.add_argument("--tests", default="dv/mutants/unit_tests.tsv",
                        help="unit to test target map")
    args = parser.parse_args()

    tests = {}
    with open(os.path.join(args.root, args.tests)) as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and not row[0].startswith("#"):
                tests[row[0]] = row[1]

    rows = []
    table = os.path.join(args.root, args.table)
    if os.path.exists(table):
        with open(table) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}

    units = rtl_units(args.root)
    if args.units:
        wanted = args.units.split(",")
        missing = [unit for unit in wanted if unit not in units]
        if missing:
            print("no file list for unit %s" % ", ".join(missing))
            return 1
        units = {unit: units[unit] for unit in wanted}
    pools = candidates(args.root, units)
    share = quotas(pools, args.count)
    drawn = []
    want_control = args.count // 2
    for area in sorted(pools):
        control = [c for c in pools[area][0] if tuple(c.split("\t")[1:]) not in taken]
        data = [d for d in pools[area][1] if tuple(d.split("\t")[1:]) not in taken]
        # alternate the odd unit between control and data so the halves balance
        n_control = share[area] // 2
        if share[area] % 2 and want_control > sum(1 for k, _ in drawn if k == "control") + n_control:
            n_control += 1
        drawn += [("control", e) for e in shuf(control, n_control, args.seed + "-control-" + area)]
        drawn += [("data", e) for e in shuf(data, share[area] - n_control,
                                            args.seed + "-data-" + area)]

    next_id = len(rows) + 1
    for kind, entry in drawn:
        area, path, number = entry.split("\t")
        with open(os.path.join(args.root, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        operator, new_text = mutate(text)
        rows.append({"id": "M%02d" % next_id, "unit": area, "kind": kind, "file": path,
                     "line": number, "operator": operator, "old": text.strip(),
                     "new": new_text.strip(), "test": tests.get(area, "test-top")})
        next_id += 1

    with open(table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=TABLE_FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print("%d rows in %s" % (len(rows), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
