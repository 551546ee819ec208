#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test named for it.

The test column holds a make target and the variables that narrow it to the
configuration that kills the mutant (for example "test-commit COMMIT_DEPTHS=64").
Every distinct test is first run once on an unmutated copy and must pass there;
the mutants of a test whose unmutated run fails are not run and count as failed.
All copies compile through one shared ccache, so a mutant rebuilds only the
objects that its changed line alters, once the unmutated run has filled the cache.

A mutant is killed when its test prints a line that starts with FAIL, other
than a failure listed as known (the run is stopped there), or reports a
failure in its closing line ("N passed, N failed" with N failed above zero).
A build error (even one that a target counts as a failed test), a wall-clock
time-out or a missing closing line is no kill.
Survivors and errors fail the run unless the mutant is waived in the waiver file
with a reason. Mutants proved equivalent are not run, and the proof target is printed.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

SUMMARY = re.compile(r"^(?:\S+: )?(\d+) passed, (\d+) failed", re.MULTILINE)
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


def stop_group(process):
    try:
        os.killpg(process.pid, signal.SIGTERM)
    except ProcessLookupError:
        pass


def run_make(dest, test, timeout, make_args, env):
    """Run one test in dest. Returns (output, first failure line, expired, exit code, CPU s)."""
    command = ["make", "--no-print-directory"] + shlex.split(test) + \
        ["BUILD_DIR=build", "JOBS=1"] + make_args
    process = subprocess.Popen(command, cwd=dest, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True, env=env)
    expired = threading.Event()

    def stop():
        expired.set()
        stop_group(process)

    timer = threading.Timer(timeout, stop)
    timer.start()
    output = []
    first_failure = None
    # Stop at the first failing check: the mutant is killed, and the rest of the
    # target would only add run time.
    for line in process.stdout:
        output.append(line)
        if FAILURE.match(line) and "known failure" not in line:
            first_failure = line.strip()
            stop_group(process)
            break
    process.stdout.close()
    # wait4 gives the CPU time of the whole test, every process below make included
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = code = os.waitstatus_to_exitcode(status)
    timer.cancel()
    return "".join(output), first_failure, expired.is_set(), code, usage.ru_utime + usage.ru_stime


def run_base(root, work, test, timeout, make_args, env):
    """Run one test on an unmutated copy; the verdict is passed or the reason it did not."""
    start = time.monotonic()
    dest = os.path.join(work, "base", re.sub(r"[^A-Za-z0-9]+", "_", test).strip("_"))
    copy_tree(root, dest)
    output, first_failure, expired, code, cpu = run_make(dest, test, timeout, make_args, env)
    summary = SUMMARY.findall(output)
    if first_failure:
        verdict, detail = "failed", first_failure[:160]
    elif expired:
        verdict, detail = "timeout", ""
    elif not summary:
        verdict, detail = "no-result", output[-2000:]
    elif sum(int(f) for _, f in summary) or code:
        verdict, detail = "failed", output[-2000:]
    else:
        verdict, detail = "passed", ""
        shutil.rmtree(dest, ignore_errors=True)
    return test, verdict, detail, time.monotonic() - start, cpu


def run_mutant(root, work, row, timeout, make_args, env):
    start = time.monotonic()
    ident, verdict, detail, cpu = mutant_verdict(root, work, row, timeout, make_args, env)
    return ident, verdict, detail, time.monotonic() - start, cpu


def mutant_verdict(root, work, row, timeout, make_args, env):
    dest = os.path.join(work, row["id"])
    copy_tree(root, dest)
    path = os.path.join(dest, row["file"])
    if not mutate(path, row, path):
        return row["id"], "line-gone", "", 0.0
    output, first_failure, expired, _, cpu = run_make(dest, row["test"], timeout, make_args, env)
    # A testbench that does not build also prints a failed closing line, which is no kill.
    if BUILD_FAILURE.search(output):
        return row["id"], "build-error", output[-2000:], cpu
    if first_failure:
        shutil.rmtree(dest, ignore_errors=True)
        return row["id"], "killed", "  " + first_failure[:160], cpu
    if expired:
        return row["id"], "timeout", "", cpu
    summary = SUMMARY.findall(output)
    if not summary:
        return row["id"], "no-result", output[-2000:], cpu
    failed = sum(int(f) for _, f in summary)
    shutil.rmtree(dest, ignore_errors=True)
    return row["id"], "killed" if failed else "survived", "", cpu


def read_reasons(path, fields=2):
    reasons = {}
    if os.path.exists(path):
        with open(path) as handle:
            for row in csv.reader(handle, delimiter="\t"):
                if row and not row[0].startswith("#"):
                    if len(row) < fields or not all(f.strip() for f in row[:fields]):
                        sys.exit("%s: line for %s has no reason" % (path, row[0]))
                    reasons[row[0]] = row[1:fields]
    return reasons


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/ci_units.txt",
                        help="units whose mutants run; the others are listed as not run")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--survivors", default="dv/mutants/known_survivors.tsv",
                        help="survivors listed as known issues until their test lands")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.tsv",
                        help="mutants proved equivalent, with the make target of the proof")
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
    waived = {k: v[0] for k, v in read_reasons(os.path.join(root, args.waivers)).items()}
    known = {k: v[0] for k, v in read_reasons(os.path.join(root, args.survivors)).items()}
    equivalent = read_reasons(os.path.join(root, args.equivalent), fields=3)

    only = args.only.split(",") if args.only else None
    by_id = {row["id"]: row for row in rows}
    if only:
        selected = [by_id[ident] for ident in only if ident in by_id]
    else:
        selected = [row for row in rows if row["unit"] in units]
        for row in rows:
            if row["unit"] not in units:
                print("%s %-8s not run: its unit is not in the unit list" % (row["id"], row["unit"]))
    for row in selected:
        if row["id"] in equivalent:
            target, reason = equivalent[row["id"]]
            print("%s equivalent, not run: %s (proof: make %s)" % (row["id"], reason, target))
    selected = [row for row in selected if row["id"] not in equivalent]

    work = os.path.join(root, args.work)
    os.makedirs(work, exist_ok=True)
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", os.path.join(work, "ccache"))
    env["CCACHE_BASEDIR"] = work
    env["CCACHE_NOHASHDIR"] = "1"
    env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    make_args = shlex.split(args.make_args)

    # Each distinct test runs unmutated first; its mutants start once it has passed.
    tests = []
    for row in selected:
        if row["test"] not in tests:
            tests.append(row["test"])
    results = {}
    total_cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        kind = {pool.submit(run_base, root, work, test, args.timeout, make_args, env): "base"
                for test in tests}
        waiting = set(kind)
        while waiting:
            done, waiting = concurrent.futures.wait(waiting,
                                                    return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name, verdict, detail, seconds, cpu = future.result()
                total_cpu += cpu
                if kind[future] == "mutant":
                    results[name] = verdict
                    print("%s %s in %d s, %d CPU s" % (name, verdict, seconds, cpu), flush=True)
                    if detail:
                        print(detail)
                    continue
                print("unmutated %s: %s in %d s, %d CPU s" % (name, verdict, seconds, cpu), flush=True)
                if detail:
                    print(detail)
                for row in selected:
                    if row["test"] != name:
                        continue
                    if verdict == "passed":
                        started = pool.submit(run_mutant, root, work, row, args.timeout,
                                              make_args, env)
                        kind[started] = "mutant"
                        waiting.add(started)
                    else:
                        results[row["id"]] = "unmutated-" + verdict
                        print("%s not run: its test does not pass unmutated" % row["id"])

    print("test runs: %d CPU s" % total_cpu)
    if shutil.which("ccache"):
        stats = subprocess.run(["ccache", "--print-stats"], env=env, capture_output=True,
                               text=True).stdout
        counts = dict(line.split("\t", 1) for line in stats.splitlines() if "\t" in line)
        hits = int(counts.get("direct_cache_hit", 0)) + int(counts.get("preprocessed_cache_hit", 0))
        print("ccache: %d hits, %s misses" % (hits, counts.get("cache_miss", "0")))

    bad = [i for i, v in results.items()
           if v != "killed" and i not in waived and i not in known]
    for ident in sorted(results):
        if results[ident] != "killed" and ident in waived:
            print("%s waived: %s" % (ident, waived[ident]))
        elif results[ident] != "killed" and ident in known:
            print("%s known issue: %s" % (ident, known[ident]))
        elif results[ident] == "killed" and ident in known:
            print("%s is now killed: remove it from the known survivors" % ident)
    killed = sum(1 for v in results.values() if v == "killed")
    print("mutants: %d passed, %d failed" % (killed, len(bad)))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
