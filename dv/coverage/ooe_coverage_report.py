#!/usr/bin/env python3
"""Merge the coverage data of every run, apply the exclusions and report RTL coverage."""

import argparse
import collections
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys

# Verilator files case items and else-if arms as line points. They are also decision arms,
# so they count as branches as well as lines.
ARM_COMMENTS = {"if", "else", "elsif", "case"}
COVER_TYPES = {"user", "covergroup"}


def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields


def join_point(fields):
    return "".join(f"\x01{k}\x02{v}" for k, v in sorted(fields.items()))


def read_data(path, points):
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            quoted, _, count = line[3:].rpartition("' ")
            if not line.startswith("C '") or not count.strip().isdigit():
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = parse_point(quoted)
            if fields.get("t") not in COVER_TYPES:
                # One point per source position: every instance, parameter build and
                # testbench adds to it. One module a file, so the file names the module.
                module = os.path.splitext(os.path.basename(fields.get("f", "")))[0]
                kind = fields.get("page", "").partition("/")[0]
                position = (fields.get("f"), fields.get("l"), fields.get("n"),
                            fields.get("t"), fields.get("o"))
                fields.update(page=f"{kind}/{module}", h=module)
            else:
                # A cover point is one label of one cover module, summed over its instances.
                # Verilator names a parameterized module copy <module>__<suffix>.
                module = fields.get("page", "").partition("/")[2].partition("__")[0]
                fields = {"t": fields["t"], "page": fields.get("page", ""), "o": fields.get("o", ""),
                          "f": fields.get("f", ""), "l": fields.get("l", ""), "h": module}
                position = ("cover", module, fields["o"])
            entry = points.setdefault(position, [join_point(fields), 0])
            entry[1] += int(count)


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            pattern, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}:{number}: exclusion {pattern} has no reason")
            name, _, lines = pattern.partition(":")
            first, _, last = lines.partition("-")
            span = (int(first), int(last or first)) if first else None
            rules.append({"where": f"{path}:{number}", "file": name, "span": span, "used": 0})
    return rules


def excluded(fields, rules):
    for rule in rules:
        if not fnmatch.fnmatch(fields.get("f", ""), rule["file"]):
            continue
        if rule["span"] and not rule["span"][0] <= int(fields.get("l", 0)) <= rule["span"][1]:
            continue
        rule["used"] += 1
        return True
    return False


def stale_sources(folder):
    """RTL files that changed after a build in folder read them."""
    stale = set()
    for listing in glob.glob(os.path.join(folder, "**", "*__verFiles.dat"), recursive=True):
        with open(listing) as handle:
            for line in handle:
                fields = line.split()
                if not fields or fields[0] != "S" or not fields[-1].startswith('"rtl/'):
                    continue
                path = fields[-1].strip('"')
                try:
                    status = os.stat(path)
                except OSError:
                    stale.add(path)
                    continue
                if (status.st_size, int(status.st_mtime)) != (int(fields[1]), int(fields[3])):
                    stale.add(path)
    return stale


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def read_cover_list(path):
    """Cover points that the files of a cover list declare, as (module, label)."""
    declared = []
    folder = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(path))))
    with open(path) as handle:
        names = [line.split()[0] for line in handle if line.strip() and not line.startswith(("+", "#", "//"))]
    for name in names:
        with open(name if os.path.isabs(name) else os.path.join(folder, name)) as handle:
            text = handle.read()
        module = None
        for match in re.finditer(r"^module\s+(\w+)|^\s*(\w+)\s*:\s*\n\s*cover\s+property", text, re.M):
            if match.group(1):
                module = match.group(1)
            else:
                declared.append((module, match.group(2)))
    return declared


def read_known_points(path):
    known = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}:{number}: known cover point {name} has no reason")
            known[name] = reason.strip()
    return known


def kind_columns(fields):
    """Table columns a point counts in: 0 for lines, 2 for branches."""
    kind = fields.get("t", "")
    columns = []
    if kind == "line":
        columns.append(0)
    if kind == "branch" or (kind == "line" and fields.get("o") in ARM_COMMENTS):
        columns.append(2)
    return columns


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--builds", required=True)
    parser.add_argument("--sets", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--covers", default=os.path.join(here, "cover.f"))
    parser.add_argument("--known-covers", default=os.path.join(here, "cover_known.txt"))
    args = parser.parse_args()
    problems = []

    # RUN DATA
    by_set = {}
    for name in args.sets.split():
        folder = os.path.join(args.data, name)
        by_set[name] = {}
        try:
            with open(os.path.join(folder, "status")) as handle:
                status = int(handle.read().strip())
        except (OSError, ValueError):
            status = None
        files = sorted(glob.glob(os.path.join(folder, "run_*.dat")))
        empty = [f for f in files if os.path.getsize(f) == 0]
        for path in files:
            if os.path.getsize(path):
                try:
                    read_data(path, by_set[name])
                except ValueError as error:
                    problems.append(str(error))
        print(f"set {name:10s} {len(files) - len(empty):4d} runs with data, "
              f"{len(empty)} without, test target exit {status}")
        # Line numbers of a file edited during the run no longer match its data.
        for path in sorted(stale_sources(os.path.join(args.builds, name))):
            problems.append(f"{path} changed after the test-{name} build read it")
        if status != 0:
            problems.append(f"test-{name} did not pass (exit {status}), see {folder}/test.log")
        if len(files) == len(empty):
            problems.append(f"test-{name} wrote no coverage data")
        elif empty:
            problems.append(f"test-{name}: {len(empty)} runs stopped without writing coverage data")
    points = {}
    for set_points in by_set.values():
        for position, (key, count) in set_points.items():
            points.setdefault(position, [key, 0])[1] += count

    # EXCLUSIONS AND UNITS
    rules = read_exclusions(args.exclusions)
    kept = {}
    covers = {}
    for position, (key, count) in points.items():
        fields = parse_point(key)
        if fields.get("t", "") in COVER_TYPES:
            covers[(position[1], position[2])] = count
            continue
        if not fields.get("f", "").startswith("rtl/") or excluded(fields, rules):
            continue
        kept[key] = count
    for rule in rules:
        if not rule["used"]:
            problems.append(f"{rule['where']}: exclusion matches no coverage point")

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = collections.Counter()
    for key, count in kept.items():
        fields = parse_point(key)
        unit = fields["f"].split("/")[1]
        columns = kind_columns(fields)
        if not columns:
            problems.append(f"point of unknown type {fields.get('t')} in {fields['f']}")
        for column in columns:
            table[unit][column] += count > 0
            table[unit][column + 1] += 1
        if count == 0:
            missed[fields["f"]] += 1

    # FIGURES OF EACH SET, over the points that its own builds hold
    set_table = {}
    for name, set_points in by_set.items():
        row = [0, 0, 0, 0]
        for key, count in set_points.values():
            if key not in kept:
                continue
            for column in kind_columns(parse_point(key)):
                row[column] += count > 0
                row[column + 1] += 1
        set_table[name] = row

    # DATA FILE AND ANNOTATION
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "coverage.dat")
    with open(merged, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key in sorted(kept):
            handle.write(f"C '{key}' {kept[key]}\n")
    annotated = os.path.join(args.out, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    command = ["verilator_coverage", "--annotate-all", "--annotate-min", "1",
               "--annotate", annotated, merged]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(args.out, "verilator_coverage.log"), "w") as handle:
        handle.write(result.stdout)
    if result.returncode != 0:
        problems.append(f"verilator_coverage failed, see {args.out}/verilator_coverage.log")
    with open(os.path.join(args.out, "uncovered.txt"), "w") as handle:
        for key in sorted(kept, key=lambda k: (parse_point(k)["f"], int(parse_point(k)["l"]))):
            fields = parse_point(key)
            if kept[key] == 0:
                handle.write(f"{fields['f']}:{fields['l']} {fields['t']} {fields.get('o', '')}\n")

    # REPORT
    print("\nLines are Verilator --coverage-line block points: one per statement block, case item")
    print("and else-if arm, so a line counts as covered when its block was entered. This overstates")
    print("statement coverage. Branches are every if/else and ?: arm (v_branch) plus every case item")
    print("and if/else-if arm. Points are merged by source position over instances, builds and runs.")
    print(f"\n{'set':10s} {'lines':>21s} {'branches':>21s}")
    for name, row in set_table.items():
        print(f"{name:10s} {row[0]:6d}/{row[1]:6d} {percent(row[0], row[1]):6.1f}% "
              f"{row[2]:6d}/{row[3]:6d} {percent(row[2], row[3]):6.1f}%")
    print(f"\n{'unit':10s} {'lines':>21s} {'branches':>21s}")
    total = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        print(f"{unit:10s} {row[0]:6d}/{row[1]:6d} {percent(row[0], row[1]):6.1f}% "
              f"{row[2]:6d}/{row[3]:6d} {percent(row[2], row[3]):6.1f}%")
    line_cov, branch_cov = percent(total[0], total[1]), percent(total[2], total[3])
    print(f"{'total':10s} {total[0]:6d}/{total[1]:6d} {line_cov:6.1f}% "
          f"{total[2]:6d}/{total[3]:6d} {branch_cov:6.1f}%")
    print("\nmost uncovered points by file:")
    for name, count in missed.most_common(10):
        print(f"  {count:5d}  {name}")
    print(f"annotated sources in {annotated}, uncovered points in {args.out}/uncovered.txt")

    # COVER POINTS
    declared = read_cover_list(args.covers)
    known = read_known_points(args.known_covers)
    labels = [label for _, label in declared]
    for label in sorted({label for label in labels if labels.count(label) > 1}):
        problems.append(f"cover point {label} is declared twice")
    for module, label in sorted(covers):
        if (module, label) not in declared:
            problems.append(f"cover point {module}.{label} is in the data but not in {args.covers}")
    lines = []
    hit = 0
    for module, label in declared:
        count = covers.get((module, label))
        if count is None:
            state = "MISSING"
            problems.append(f"cover point {label} ({module}) is in no build's data")
        elif count > 0:
            state = "hit"
            hit += 1
            if label in known:
                problems.append(f"cover point {label} is hit but listed as known in {args.known_covers}")
        elif label in known:
            state = "KNOWN"
        else:
            state = "NEVER"
            problems.append(f"cover point {label} ({module}) was never hit")
        lines.append(f"{label:48s} {module:24s} {count if count is not None else '-':>12} {state}")
    for label in sorted(known):
        if label not in labels:
            problems.append(f"{args.known_covers}: {label} names no cover point")
    print(f"\n{'cover point':48s} {'module':24s} {'hits':>12s}")
    print("\n".join(lines))
    for module, label in declared:
        if label in known and not covers.get((module, label)):
            print(f"known  {label}: {known[label]}")
    print(f"cover points: {hit} of {len(declared)} hit, "
          f"{sum(1 for _, label in declared if label in known and not covers.get((_, label)))} known")
    with open(os.path.join(args.out, "cover_points.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    if total[1] == 0:
        problems.append("no RTL coverage points in the data")
    if line_cov < args.goal:
        problems.append(f"line coverage {line_cov:.1f}% is below {args.goal:.0f}%")
    if branch_cov < args.goal:
        problems.append(f"branch coverage {branch_cov:.1f}% is below {args.goal:.0f}%")
    if not declared:
        problems.append(f"{args.covers} declares no cover points")
    for problem in problems:
        print(f"FAIL  {problem}")
    print("coverage " + ("failed" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
