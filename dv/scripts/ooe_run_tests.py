#!/usr/bin/env python3
"""Run the test list on the standalone ISA model or on the engine testbench."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time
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


def run(command, log, timeout):
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") if isinstance(
            error.stdout, bytes) else (error.stdout or "")
        output += f"\nTIMEOUT after {timeout} s\n"
        code = -1
    except OSError as error:
        output, code = f"cannot run {command[0]}: {error}\n", -1
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n" + output)
    return code, output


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
    try:
        result = run_checks(test, args, binary, variant, name)
    except Exception as error:  # a crash of the runner itself fails the test
        result = name, False, f"runner error: {error!r}"[:200]
    return result + (time.monotonic() - start,)


def run_checks(test, args, binary, variant, name):
    folder = os.path.join(args.build, "runs", args.mode, name)
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "run.log")
    open(log, "w").close()
    program = os.path.join(args.build, "progs", test["program"])
    trace = os.path.join(folder, "commits.log")
    seed = zlib.crc32(name.encode()) % 100000 + 1

    if args.mode == "model":
        command = [binary, f"+image={program}.hex", f"+commit_log={trace}"]
    else:
        command = [binary, f"+image={program}.hex", f"+commit_log={trace}",
                   f"+seed={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        command += test["plusargs"]
    for path in (binary, f"{program}.hex"):
        if not os.path.isfile(path):
            return name, False, f"missing {path}"
    code, output = run(command, log, args.timeout)
    if not simulation_passed(code, output):
        return name, False, first_error(code, output)[:200]

    if test["spike"]:
        code, output = run([sys.executable, COMPARE, f"{program}.elf", trace,
                            "--spike-log", os.path.join(folder, "spike.log")], log, args.timeout)
        if code != 0:
            lines = output.strip().splitlines() or [f"exit code {code}"]
            return name, False, lines[0][:160]
    return name, True, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known")
    parser.add_argument("--mode", choices=["model", "top"], required=True)
    parser.add_argument("--group", required=True, help="groups, comma separated")
    parser.add_argument("--params", default="", help="parameter sets, one build each")
    parser.add_argument("--only", help="run only tests whose name contains this")
    parser.add_argument("--timeout", type=int, default=600)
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
    def hard_error(reason):
        return reason.startswith(("missing ", "TIMEOUT", "killed by signal", "runner error"))

    # Known failures usually run to the cycle limit, so they start first.
    def job_name(job):
        return job[0]["name"] + (f"@{job[2]}" if job[2] else "")
    jobs.sort(key=lambda job: known_reason(job_name(job)) is None)

    passed = failed = expected = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        futures = [pool.submit(run_test, t, args, b, v) for t, b, v in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, reason, seconds = future.result()
            reason_known = known_reason(name)
            name = f"{name}  {seconds:.0f} s"
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passing)" if reason_known else ""
                print(f"PASS  {name}{note}", flush=True)
            elif reason_known and not hard_error(reason):
                expected += 1
                print(f"XFAIL {name}  known issue: {reason_known}  [{reason}]", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name}  {reason}", flush=True)
    if not jobs:
        print(f"FAIL  no tests in group {args.group}")
        failed += 1
    print(f"{len(jobs)} runs in {time.monotonic() - start:.0f} s, {expected} known issues "
          f"failed as expected (XFAIL, not counted below)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
