#!/usr/bin/env python3
"""Run the test list on the standalone ISA model or on the engine testbench."""

import argparse
import concurrent.futures
import os
import resource
import signal
import subprocess
import sys
import threading
import time
import re
import zlib

HERE = os.path.dirname(os.path.abspath(__file__))
COMPARE = os.path.join(HERE, "ooe_compare_spike.py")


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 4:
                sys.exit(f"{path}:{number}: expected name, program, spike, groups")
            tests.append({"name": fields[0], "program": fields[1], "spike": fields[2] == "yes",
                          "groups": fields[3].split(","), "plusargs": fields[4:]})
    return tests


EPISODE_MISSING = re.compile(r"ERROR (dispatch bound monitor: no (capped )?\S+ episode|corner: no .*), which the test expects")
TB_ERRORS = re.compile(r"TEST FAILED: (\d+) errors")


def read_known(path):
    known = {}
    if not path:
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                if not reason.strip():
                    sys.exit(f"{path}:{number}: known issue {name} has no reason")
                known[name] = reason.strip()
    return known


def run(command, log, limits):
    """Run one command into the log and return its exit code, output and CPU seconds.

    The limit is on CPU time, so that a loaded machine does not time a run out;
    the wall-clock limit only catches a process that waits forever.
    """
    cpu_limit, wall_limit = limits
    with open(log, "ab") as handle:
        handle.write(("$ " + " ".join(command) + "\n").encode())
        handle.flush()
        start = handle.tell()
        try:
            process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
        except OSError as error:
            handle.write(f"cannot run {command[0]}: {error}\n".encode())
            return -1, f"cannot run {command[0]}: {error}\n", 0.0
        # set from here rather than in the child, which is not safe under threads
        try:
            resource.prlimit(process.pid, resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 10))
        except ProcessLookupError:
            pass
        waited_out = threading.Event()

        def stop():
            waited_out.set()
            process.kill()
        timer = threading.Timer(wall_limit, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        code = os.waitstatus_to_exitcode(status)
        process.returncode = code
    with open(log, "rb") as handle:
        handle.seek(start)
        output = handle.read().decode(errors="replace")
    seconds = usage.ru_utime + usage.ru_stime
    note = None
    if waited_out.is_set():
        note = f"TIMEOUT after {wall_limit} s"
    elif code in (-signal.SIGXCPU, -signal.SIGKILL) and seconds >= cpu_limit:
        note = f"TIMEOUT after {cpu_limit} s of CPU time"
    if note:
        output += f"\n{note}\n"
        with open(log, "a") as handle:
            handle.write(f"{note}\n")
        code = -1
    return code, output, seconds


def first_error(code, output):
    last = (output.rstrip().splitlines() or [""])[-1]
    if last.startswith("TIMEOUT"):
        return last
    lines = [l for l in output.splitlines() if "ERROR" in l or "FAILED" in l or "%Error" in l]
    # report the first error that is not a reset-cycle one, which otherwise hides the rest
    other = [l for l in lines if "first reset cycle" not in l and "TEST FAILED: 1 errors" not in l]
    if other or lines:
        return (other or lines)[0]
    if code < -1:
        return f"killed by signal {-code}"
    if code == 0:
        return "no TEST PASSED line"
    return f"exit code {code}"


def simulation_passed(code, output):
    return code == 0 and "TEST PASSED" in output and "TEST FAILED" not in output \
        and "%Error" not in output


def run_test(test, args, binary, variant):
    name = test["name"] + (f"@{variant}" if variant else "")
    start = time.monotonic()
    cpu = [0.0]
    try:
        result = run_checks(test, args, binary, variant, name, cpu)
    except Exception as error:  # a crash of the runner itself fails the test
        result = name, False, f"runner error: {error!r}"[:200], ""
    return result + (time.monotonic() - start, cpu[0])


def run_checks(test, args, binary, variant, name, cpu):
    runs = args.mode if args.seed is None else f"{args.mode}-seed{args.seed}"
    folder = os.path.join(args.build, "runs", runs, name)
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "run.log")
    open(log, "w").close()
    program = os.path.join(args.build, "progs", test["program"])
    trace = os.path.join(folder, "commits.log")
    # An entry's own +seed=N replaces the seed derived from its name, and --seed replaces both.
    plusargs = [p for p in test["plusargs"] if not p.startswith("+seed=")]
    fixed = [int(p.split("=", 1)[1]) for p in test["plusargs"] if p.startswith("+seed=")]
    seed = zlib.crc32(name.encode()) % 100000 + 1 if not fixed else fixed[-1]
    seed = seed if args.seed is None else args.seed

    if args.mode == "model":
        command = [binary, f"+image={program}.hex", f"+commit_log={trace}"]
    else:
        command = [binary, f"+image={program}.hex", f"+commit_log={trace}",
                   f"+seed={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        command += plusargs
    for path in (binary, f"{program}.hex"):
        if not os.path.isfile(path):
            return name, False, f"missing {path}", ""
    limits = (args.timeout, args.wall_timeout)
    code, output, seconds = run(command, log, limits)
    cpu[0] += seconds
    if not simulation_passed(code, output):
        return name, False, first_error(code, output)[:200], output

    if test["spike"]:
        # Spike inherits the CPU limit, so its own wall-clock limit is the runner's.
        code, output, seconds = run([sys.executable, COMPARE, f"{program}.elf", trace,
                                     "--spike-log", os.path.join(folder, "spike.log"),
                                     "--timeout", str(args.wall_timeout)], log, limits)
        cpu[0] += seconds
        if code != 0:
            lines = output.strip().splitlines() or [f"exit code {code}"]
            return name, False, lines[0][:160], output
    return name, True, "", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known")
    parser.add_argument("--mode", choices=["model", "top"], required=True)
    parser.add_argument("--group", required=True, help="groups, comma separated")
    parser.add_argument("--params", default="", help="parameter sets, one build each")
    parser.add_argument("--only", help="run only tests whose name contains this")
    parser.add_argument("--timeout", type=int, default=1800, help="CPU seconds a run may take")
    parser.add_argument("--wall-timeout", type=int, default=7200,
                        help="wall-clock seconds a run may take")
    parser.add_argument("--seed", type=int,
                        help="seed of every run in place of the one derived from the test name; "
                        "the runs go to a folder of their own")
    parser.add_argument("-j", type=int, default=3)
    args = parser.parse_args()

    groups = set(args.group.split(","))
    all_tests = read_list(args.list)
    tests = [t for t in all_tests if groups & set(t["groups"])]
    if args.only:
        tests = [t for t in tests if args.only in t["name"]]
    known = read_known(args.known)
    names = {t["name"] for t in all_tests}
    for entry in known:
        if entry.split("@")[0] not in names:
            print(f"note  known issue {entry} names no test in {args.list}")

    jobs = []
    if args.mode == "model":
        jobs = [(t, os.path.join(args.build, "model", "ooe_model"), "") for t in tests]
    elif args.params:
        for variant in args.params.split():
            binary = os.path.join(args.build, f"tb_{variant}", "ooe_tb")
            jobs += [(t, binary, variant) for t in tests]
    else:
        jobs = [(t, os.path.join(args.build, "tb_default", "ooe_tb"), "") for t in tests]

    # A known issue names one build as test@set, or every build by the bare test name.
    def known_reason(name):
        return known.get(name, known.get(name.split("@")[0]))

    # A missing file, a time-out, a crash or a runner error is never the expected failure.
    # A mismatch against the ISA model ("ERROR cycle") is never the listed reason
    # of a known issue, so it fails the run even for a listed test.
    def hard_error(reason):
        return reason.startswith(("missing ", "TIMEOUT", "killed by signal", "runner error",
                                  "ERROR cycle"))

    # A listed test fails as expected only in the forms that the known issues
    # describe: a program that misses its measured limit (a tohost case with no
    # testbench error), or a dispatch-bound episode or corner case that the test
    # expects and never saw. Any other error line, an assertion or a monitor error among them, fails
    # the run even for a listed test.
    def expected_form(output):
        lines = [l for l in output.splitlines() if "ERROR" in l or "FAILED" in l or "%Error" in l]
        episodes = [l for l in lines if EPISODE_MISSING.search(l)]
        for line in lines:
            if line in episodes:
                continue
            count = TB_ERRORS.search(line)
            if count and episodes and int(count.group(1)) == len(episodes):
                continue
            if "TEST FAILED: tohost" in line and not episodes:
                continue
            return False
        return bool(lines)

    # Known failures usually run to the cycle limit, so they start first.
    def job_name(job):
        return job[0]["name"] + (f"@{job[2]}" if job[2] else "")
    jobs.sort(key=lambda job: known_reason(job_name(job)) is None)

    passed = failed = expected = 0
    cpu_total = 0.0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        futures = [pool.submit(run_test, t, args, b, v) for t, b, v in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, reason, output, seconds, cpu = future.result()
            cpu_total += cpu
            reason_known = known_reason(name)
            name = f"{name}  {seconds:.0f} s, {cpu:.0f} s CPU"
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passing)" if reason_known else ""
                print(f"PASS  {name}{note}", flush=True)
            elif reason_known and not hard_error(reason) and expected_form(output):
                expected += 1
                print(f"XFAIL {name}  known issue: {reason_known}  [{reason}]", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name}  {reason}", flush=True)
    if not jobs:
        print(f"FAIL  no tests in group {args.group}")
        failed += 1
    print(f"{len(jobs)} runs in {time.monotonic() - start:.0f} s ({cpu_total:.0f} s CPU), "
          f"{expected} known issues failed as expected (XFAIL, not counted below)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
