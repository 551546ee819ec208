#!/usr/bin/env python3
"""Tabulate the records of the measurement programs from their run logs."""

import argparse
import glob
import os
import re
import sys

WORD = re.compile(r"^tb: perf word (\d+) = (\d+)$")
TB_COUNTS = re.compile(r"^tb: (\d+) issues, (\d+) replayed issues$")
KIND_REPLAY = 1
KIND_SPEEDUP = 2
REPLAY_LIMIT = 6.0  # percent of issues
SPEEDUP_LIMIT = 6.0  # percent more ops per cycle


def read_record(log):
    words, counts = {}, None
    with open(log) as handle:
        for line in handle:
            match = WORD.match(line.strip())
            if match:
                words[int(match.group(1))] = int(match.group(2))
            match = TB_COUNTS.match(line.strip())
            if match:
                counts = (int(match.group(1)), int(match.group(2)))
    return words, counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", help="folder of the top-level runs")
    args = parser.parse_args()

    folders = sorted(glob.glob(os.path.join(args.runs, "perf_*")))
    if not folders:
        print(f"perf: no runs in {args.runs}")
        return 1
    replay, speedup, missing = [], [], []
    for folder in folders:
        name = os.path.basename(folder)
        log = os.path.join(folder, "run.log")
        words, counts = read_record(log) if os.path.isfile(log) else ({}, None)
        kind = words.get(0)
        if kind == KIND_REPLAY and all(k in words for k in range(1, 7)):
            replay.append((name, words, counts))
        elif kind == KIND_SPEEDUP and all(k in words for k in range(1, 7)):
            speedup.append((name, words))
        else:
            missing.append(name)

    if replay:
        print("perf: replayed share of issues, counters around the kernel (limit 6%)")
        print(f"  {'program':28} {'issues':>9} {'replayed':>9} {'share':>7} {'tags missp.':>11} "
              f"{'hit-spec':>9} {'whole run (testbench)':>22}  result")
        for name, words, counts in replay:
            share = 100.0 * words[2] / words[1] if words[1] else 0.0
            whole = f"{100.0 * counts[1] / counts[0]:.2f}% of {counts[0]}" if counts and counts[0] \
                else "none"
            result = "met" if share <= REPLAY_LIMIT else "missed"
            print(f"  {name:28} {words[1]:9d} {words[2]:9d} {share:6.2f}% {words[3]:11d} "
                  f"{words[4]:9d} {whole:>22}  {result}")
    if speedup:
        print("perf: committed ops per cycle, speculation off and on by mspecctl (limit +6%)")
        print(f"  {'program':28} {'cycles off':>10} {'IPC off':>8} {'cycles on':>10} {'IPC on':>8} "
              f"{'gain':>7} {'hit-spec':>9} {'replayed':>9}  result")
        for name, words in speedup:
            ipc_off = words[2] / words[1] if words[1] else 0.0
            ipc_on = words[4] / words[3] if words[3] else 0.0
            gain = 100.0 * (ipc_on / ipc_off - 1.0) if ipc_off else 0.0
            result = "met" if gain >= SPEEDUP_LIMIT else "missed"
            print(f"  {name:28} {words[1]:10d} {ipc_off:8.3f} {words[3]:10d} {ipc_on:8.3f} "
                  f"{gain:6.2f}% {words[5]:9d} {words[6]:9d}  {result}")
    for name in missing:
        print(f"perf: {name} printed no complete record")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
