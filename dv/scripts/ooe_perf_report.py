#!/usr/bin/env python3
"""Tabulate the records of the measurement programs from their run logs."""

import argparse
import glob
import os
import re
import sys

WORD = re.compile(r"^tb: perf word (\d+) = (\d+)$")
TB_COUNTS = re.compile(r"^tb: (\d+) issues, (\d+) replayed issues$")
ACCOUNT = re.compile(r"^tb: account (\d+) (\w+) (\w+)((?: \w+=\S+)+)$")
ACCOUNT_ANY = re.compile(r"^tb: account ")
KIND_REPLAY = 1
KIND_SPEEDUP = 2
REPLAY_LIMIT = 6.0  # percent of issues
SPEEDUP_LIMIT = 6.0  # percent more ops per cycle


# ACCOUNTING GROUPS and the fields that each window must print
ACCOUNT_FIELDS = {
    "window": ["cycles", "ops"],
    "front": ["short"],
    "retire": ["blocked", "empty", "issue", "execute", "load_hit", "load_replay", "load_miss",
               "load_store",
               "verify", "remove", "other"],
    "dispatch": ["front", "control", "recover", "rob", "iq0", "iq0_cap", "iq1", "iq1_cap", "mq",
                 "mq_cap", "lq", "sq", "ckpt", "preg"],
    "ports": ["alu0", "mul", "alu1", "alu2", "div", "load", "store"],
    "load_port": ["load", "verify", "access", "replay", "atomic", "cache", "idle", "inhibit"],
    "loads": [f"{path}{suffix}" for path in ("predicted", "hit_spec", "untagged")
              for suffix in ("", "_issue", "_data", "_total")],
    "speculation": ["made", "used", "right", "wrong", "throttled", "no_tag", "lap_right",
                    "lap_wrong", "hit_fail", "issues",
                    "replayed", "lq_replays"],
    "access": ["sent", "delivered", "cancelled", "cancel_age", "wait_pick", "wait_load",
               "wait_replay", "wait_cache", "wait_atomic", "held", "missed", "wrong"],
    "wakeup": ["select", "pending", "delivered", "counter", "dc1"],
    "lap_check": ["behind", "ahead", "uncounted", "base", "break"],
    "fills": ["access", "speculative", "plain"],
    "stores": ["commits", "writes", "full", "committed", "drain_wait", "array_wait", "starve"],
    "occupancy": ["tags", "tags_exhausted", "lq", "mq", "mq_pending", "mshrs", "mshrs_full",
                  "line_reads"],
}

# Windows that each kind of record measures, in the order the program runs them
WINDOWS = {KIND_REPLAY: ["on"], KIND_SPEEDUP: ["off", "on"]}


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


def read_account(log):
    """Windows of the cycle accounting as {number: (setting, {group: {field: text}})}, and the
    lines that did not parse."""
    windows, bad = {}, []
    with open(log) as handle:
        for line in handle:
            line = line.strip()
            if not ACCOUNT_ANY.match(line):
                continue
            match = ACCOUNT.match(line)
            if not match or match.group(3) not in ACCOUNT_FIELDS:
                bad.append(line)
                continue
            number, setting, group = int(match.group(1)), match.group(2), match.group(3)
            fields = dict(pair.split("=", 1) for pair in match.group(4).split())
            window = windows.setdefault(number, (setting, {}))
            if window[0] != setting:
                bad.append(line)
                continue
            window[1][group] = fields
    return windows, bad


def check_account(windows, kind):
    """The windows in program order, or a reason why the accounting is incomplete."""
    expected = WINDOWS.get(kind)
    if expected is None:
        return None, "no record kind"
    if sorted(windows) != list(range(1, len(expected) + 1)):
        return None, f"windows {sorted(windows)}, expected {len(expected)}"
    result = []
    for number, setting in enumerate(expected, 1):
        got_setting, groups = windows[number]
        if got_setting != setting:
            return None, f"window {number} has speculation {got_setting}, expected {setting}"
        for group, names in ACCOUNT_FIELDS.items():
            fields = groups.get(group)
            if fields is None:
                return None, f"window {number} has no {group} line"
            for name in names:
                text = fields.get(name)
                if text is None:
                    return None, f"window {number} {group} has no {name}"
                if text != "-":
                    try:
                        float(text)
                    except ValueError:
                        return None, f"window {number} {group} {name}={text} is not a number"
        result.append((setting, groups))
    return result, None


def share(groups, group, name):
    cycles = int(groups["window"]["cycles"])
    value = int(groups[group][name])
    return f"{100.0 * value / cycles:.1f}" if cycles else "-"


# store counts given as shares of the window's cycles
STORE_SHARES = ("full", "drain_wait", "array_wait")

# ROWS of the accounting table: label and a function of one window's groups
ACCOUNT_ROWS = [
    ("cycles", lambda g: g["window"]["cycles"]),
    ("ops per cycle", lambda g: f"{int(g['window']['ops']) / int(g['window']['cycles']):.3f}"
     if int(g["window"]["cycles"]) else "-"),
    ("front end < 4 ops %", lambda g: share(g, "front", "short")),
] + [
    (f"retire blocked, {name} %", (lambda name: lambda g: share(g, "retire", name))(name))
    for name in ACCOUNT_FIELDS["retire"]
] + [
    (f"dispatch stall, {name} %", (lambda name: lambda g: share(g, "dispatch", name))(name))
    for name in ACCOUNT_FIELDS["dispatch"]
] + [
    (f"port busy, {name} %", (lambda name: lambda g: share(g, "ports", name))(name))
    for name in ACCOUNT_FIELDS["ports"]
] + [
    (f"load port, {name} %", (lambda name: lambda g: share(g, "load_port", name))(name))
    for name in ACCOUNT_FIELDS["load_port"]
] + [
    (f"loads, {name.replace('_', ' ')}", (lambda name: lambda g: g["loads"][name])(name))
    for name in ACCOUNT_FIELDS["loads"]
] + [
    (f"speculation, {name}", (lambda name: lambda g: g["speculation"][name])(name))
    for name in ACCOUNT_FIELDS["speculation"]
] + [
    (f"access, {name.replace('_', ' ')}", (lambda name: lambda g: g["access"][name])(name))
    for name in ACCOUNT_FIELDS["access"]
] + [
    (f"wakeup, {name}", (lambda name: lambda g: g["wakeup"][name])(name))
    for name in ACCOUNT_FIELDS["wakeup"]
] + [
    (f"lap wrong, {name}", (lambda name: lambda g: g["lap_check"][name])(name))
    for name in ACCOUNT_FIELDS["lap_check"]
] + [
    (f"fills, {name}", (lambda name: lambda g: g["fills"][name])(name))
    for name in ACCOUNT_FIELDS["fills"]
] + [
    (f"stores, {name.replace('_', ' ')}" + (" %" if name in STORE_SHARES else ""),
     (lambda name: lambda g: share(g, "stores", name) if name in STORE_SHARES
      else g["stores"][name])(name))
    for name in ACCOUNT_FIELDS["stores"]
] + [
    (f"occupancy, {name}", (lambda name: lambda g: g["occupancy"][name])(name))
    for name in ACCOUNT_FIELDS["occupancy"]
]


def print_account(accounts):
    """One table, a column for each program and setting, a row for each count."""
    columns = []
    for name, windows in accounts:
        short = name.replace("perf_speedup_", "").replace("perf_replay_", "")
        for setting, groups in windows:
            columns.append((f"{short[:12]}/{setting}", groups))
    print("perf: cycle accounting of the measured call, shares in percent of its cycles; "
          "load delays in cycles from rename to select (issue), select to load bus (data) and "
          "rename to load bus (total)")
    print(f"  {'':30}" + "".join(f" {label:>15}" for label, _ in columns))
    for label, value in ACCOUNT_ROWS:
        print(f"  {label:30}" + "".join(f" {value(groups):>15}" for _, groups in columns))


def print_rename_to_write(accounts):
    """Rename to load bus of predicted and hit-speculated loads, speculation on."""
    print("perf: rename to load bus in cycles, speculation on; predicted loads must take "
          "no longer than hit-speculated ones")
    print(f"  {'program':28} {'predicted':>9} {'cycles':>7} {'hit-spec':>9} {'cycles':>7}  result")
    for name, windows in accounts:
        for setting, groups in windows:
            if setting != "on":
                continue
            loads = groups["loads"]
            predicted, hit_spec = loads["predicted_total"], loads["hit_spec_total"]
            if predicted == "-" or hit_spec == "-":
                result = "no pair"
            else:
                result = "met" if float(predicted) <= float(hit_spec) else "missed"
            print(f"  {name:28} {loads['predicted']:>9} {predicted:>7} {loads['hit_spec']:>9} "
                  f"{hit_spec:>7}  {result}")


def seed_speedups(folder):
    """{program: (ops per cycle off, on)} of the speedup records of one seed's runs."""
    result = {}
    for log in sorted(glob.glob(os.path.join(folder, "perf_speedup_*", "run.log"))):
        words, _ = read_record(log)
        if words.get(0) == KIND_SPEEDUP and all(k in words for k in range(1, 5)) \
                and words[1] and words[3]:
            result[os.path.basename(os.path.dirname(log))] = (words[2] / words[1],
                                                              words[4] / words[3])
    return result


def print_seeds(folders):
    """Mean and spread (largest minus smallest) of each speedup figure over the seeds."""
    seeds = [seed_speedups(folder) for folder in folders]
    names = sorted(set().union(*seeds))
    print(f"perf: committed ops per cycle over {len(folders)} L2-model seeds, mean and spread")
    print(f"  {'program':28} {'seeds':>5} {'IPC off':>8} {'spread':>7} {'IPC on':>8} {'spread':>7} "
          f"{'gain':>7} {'spread':>7}  on >= off")
    incomplete = []
    for name in names:
        runs = [seed[name] for seed in seeds if name in seed]
        if len(runs) != len(folders):
            incomplete.append(name)
        offs = [off for off, _ in runs]
        ons = [on for _, on in runs]
        gains = [100.0 * (on / off - 1.0) for off, on in runs]
        mean_off, mean_on = sum(offs) / len(offs), sum(ons) / len(ons)
        print(f"  {name:28} {len(runs):5d} {mean_off:8.3f} {max(offs) - min(offs):7.3f} "
              f"{mean_on:8.3f} {max(ons) - min(ons):7.3f} {sum(gains) / len(gains):6.2f}% "
              f"{max(gains) - min(gains):6.2f}%  {'yes' if mean_on >= mean_off else 'no'}")
    for name in incomplete:
        print(f"perf: {name} has no complete record for every seed")
    return incomplete


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", help="folder of the top-level runs")
    parser.add_argument("seed_runs", nargs="*", help="folders of the runs with other seeds")
    args = parser.parse_args()

    # runs of the parameter-end builds (name@set) belong to make test-perf-params
    folders = [folder for folder in sorted(glob.glob(os.path.join(args.runs, "perf_*")))
               if "@" not in os.path.basename(folder)]
    if not folders:
        print(f"perf: no runs in {args.runs}")
        return 1
    replay, speedup, missing, accounts, unaccounted = [], [], [], [], []
    for folder in folders:
        name = os.path.basename(folder)
        log = os.path.join(folder, "run.log")
        words, counts = read_record(log) if os.path.isfile(log) else ({}, None)
        kind = words.get(0)
        windows, bad = read_account(log) if os.path.isfile(log) else ({}, ["no run log"])
        checked, reason = check_account(windows, kind)
        if bad:
            unaccounted.append((name, f"unparsed line '{bad[0]}'"))
        elif reason:
            unaccounted.append((name, reason))
        else:
            accounts.append((name, checked))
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
    if accounts:
        print_rename_to_write(accounts)
        print_account(accounts)
    incomplete = print_seeds([args.runs] + args.seed_runs) if args.seed_runs else []
    for name in missing:
        print(f"perf: {name} printed no complete record")
    for name, reason in unaccounted:
        print(f"perf: {name} cycle accounting incomplete: {reason}")
    return 1 if missing or unaccounted or incomplete else 0


if __name__ == "__main__":
    sys.exit(main())
