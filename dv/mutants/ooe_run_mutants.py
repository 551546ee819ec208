#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test named for it.

A mutant is killed when its test prints a line that starts with FAIL, other
than a failure listed as known (the run is stopped there), or reports a
failure in its closing line ("N passed, N failed" with N failed above zero).
A build error or a missing closing line is no kill.
Survivors and errors fail the run unless the mutant is waived in the waiver file
with a reason.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

SUMMARY = re.compile(r"^(?:\w+: )?(\d+) passed, (\d+) failed", re.MULTILINE)
FAILURE = re.compile(r"^FAIL\b")
# a testbench that did not build, as opposed to an assertion or check that failed
BUILD_FAILURE = re.compile(r"\(build|%Error: Exiting due to|: error: ")


def copy_tree(root, dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=root,
                           capture_output=True, text=True, check=True).stdout.split()
    for path in files:
        target = os.path.join(dest, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(root, path), target)


def mutate(source, row, target):
    """Write the mutated copy of source to target; False when the line is gone."""
    with open(source) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return False
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(root, work, row, timeout, make_args):
    start = time.monotonic()
    verdict = run_test(root, work, row, timeout, make_args)
    return verdict + (time.monotonic() - start,)


def run_test(root, work, row, timeout, make_args):
    dest = os.path.join(work, row["id"])
    copy_tree(root, dest)
    path = os.path.join(dest, row["file"])
    if not mutate(path, row, path):
        return row["id"], "line-gone", ""

    # Stop at the first failing test: the mutant is killed, and the rest of a
    # long target such as test-top would only add run time.
    process = subprocess.Popen(["make", "--no-print-directory", row["test"], "BUILD_DIR=build",
                                "JOBS=1"] + make_args, cwd=dest, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        stop_group(process)

    timer = threading.Timer(timeout, stop)
    timer.start()
    output = []
    first_failure = None
    for line in process.stdout:
        output.append(line)
        if FAILURE.match(line) and "known failure" not in line:
            first_failure = line.strip()
            stop_group(process)
            break
    process.stdout.close()
    process.wait()
    timer.cancel()
    output = "".join(output)
    if first_failure and BUILD_FAILURE.search(output):
        return row["id"], "build-error", output[-2000:]
    if first_failure:
        shutil.rmtree(dest, ignore_errors=True)
        return row["id"], "killed", "  " + first_failure[:160]
    if expired.is_set():
        return row["id"], "timeout", ""
    summary = SUMMARY.findall(output)
    if not summary:
        return row["id"], "no-result", output[-2000:]
    failed = sum(int(f) for _, f in summary)
    shutil.rmtree(dest, ignore_errors=True)
    return row["id"], "killed" if failed else "survived", ""


def stop_group(process):
    try:
        os.killpg(process.pid, signal.SIGTERM)
    except ProcessLookupError:
        pass


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/ci_units.txt",
                        help="units whose mutants run; the others are listed as not run")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--survivors", default="dv/mutants/known_survivors.tsv",
                        help="survivors listed as known issues until their test lands")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--make-args", default="DV_JOBS=1 ISSUE_JOBS=1",
                        help="variables passed to each test run, to keep one run near one core")
    parser.add_argument("--only", help="comma-separated mutant ids to run, whatever their unit")
    parser.add_argument("--write", nargs=2, metavar=("ID", "FILE"),
                        help="write the mutated file of one mutant and run nothing")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    with open(os.path.join(root, args.table)) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.write:
        row = next((r for r in rows if r["id"] == args.write[0]), None)
        if row is None or not mutate(os.path.join(root, row["file"]), row, args.write[1]):
            print("%s: no such mutant or its line is gone" % args.write[0])
            return 1
        return 0
    with open(os.path.join(root, args.units)) as handle:
        units = {line.split("#")[0].strip() for line in handle} - {""}
    waived = {}
    waiver_path = os.path.join(root, args.waivers)
    if os.path.exists(waiver_path):
        with open(waiver_path) as handle:
            for row in csv.reader(handle, delimiter="\t"):
                if row and not row[0].startswith("#"):
                    waived[row[0]] = row[1]

    known = {}
    survivor_path = os.path.join(root, args.survivors)
    if os.path.exists(survivor_path):
        with open(survivor_path) as handle:
            for row in csv.reader(handle, delimiter="\t"):
                if row and not row[0].startswith("#"):
                    known[row[0]] = row[1]

    only = args.only.split(",") if args.only else None
    by_id = {row["id"]: row for row in rows}
    if only:
        selected = [by_id[ident] for ident in only if ident in by_id]
    else:
        selected = [row for row in rows if row["unit"] in units]
    for row in rows:
        if not only and row["unit"] not in units:
            print("%s %-8s not run: its unit is not in the unit list" % (row["id"], row["unit"]))
    work = os.path.join(root, args.work)
    os.makedirs(work, exist_ok=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, root, work, row, args.timeout, args.make_args.split())
                   for row in selected]
        for future in concurrent.futures.as_completed(futures):
            ident, verdict, detail, seconds = future.result()
            results[ident] = verdict
            print("%s %s in %d s" % (ident, verdict, seconds), flush=True)
            if detail:
                print(detail)

    killed = sum(1 for v in results.values() if v == "killed")
    bad = [i for i, v in results.items()
           if v != "killed" and i not in waived and i not in known]
    for ident in sorted(results):
        if results[ident] != "killed" and ident in waived:
            print("%s waived: %s" % (ident, waived[ident]))
        elif results[ident] != "killed" and ident in known:
            print("%s known issue: %s" % (ident, known[ident]))
        elif results[ident] == "killed" and ident in known:
            print("%s is now killed: remove it from the known survivors" % ident)
    print("mutants: %d passed, %d failed" % (killed, len(bad)))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
