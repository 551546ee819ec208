#!/usr/bin/env python3
"""Apply the known-issues list to a unit testbench log.

A line "FAIL <name> ..." whose name is listed in the known-issues file is shown
as XFAIL and not counted. The closing "N passed, N failed" line is recounted.
A log without a closing line fails.
"""
import re
import sys

CLOSING = re.compile(r"^(\d+) passed, (\d+) failed$")


def main():
    log_path, known_path = sys.argv[1], sys.argv[2]
    known = set()
    with open(known_path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split()[0])
    passed = failed = None
    xfail = 0
    with open(log_path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            closing = CLOSING.match(line)
            if closing:
                passed, failed = int(closing.group(1)), int(closing.group(2))
                continue
            words = line.split()
            if len(words) > 1 and words[0] == "FAIL" and words[1] in known:
                print("XFAIL" + line[4:] + "  (listed in dv/known_issues.txt)")
                xfail += 1
                continue
            print(line)
    if passed is None:
        print("0 passed, 1 failed")
        return 1
    failed -= xfail
    print("%d known issues failed as expected (XFAIL, not counted below)" % xfail)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
