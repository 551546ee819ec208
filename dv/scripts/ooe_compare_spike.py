#!/usr/bin/env python3
"""Run Spike on an ELF and compare its commit log with a trace log."""

import argparse
import os
import re
import shutil
import subprocess
import sys

SPIKE_ISA = "rv64ima_zicsr_zicntr_zifencei_zba_zbb"
SPIKE_MEMORY = "-m0x80000000:0x1000000"
RAM_BASE = 0x80000000
TOHOST = 0x80001000

# CSRs whose value depends on timing or on the implementation's identity
MASKED_CSRS = {0xC00, 0xC01, 0xC02, 0xB00, 0xB02, 0x344, 0xF12}
# Spike reads mhpmcounter3 to 31 and mhpmevent3 to 31 as zero, and the engine
# counts events in them
MASKED_CSRS |= set(range(0xB03, 0xB20)) | set(range(0x323, 0x340))

LINE = re.compile(r"^core\s+0: (\d) 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\)(.*)$")


class ParseError(Exception):
    pass


def parse_line(text, where):
    match = LINE.match(text)
    if not match:
        raise ParseError(f"{where}: cannot parse: {text!r}")
    priv, pc, insn, rest = match.groups()
    tokens = rest.split()
    regs = []
    mems = []
    i = 0
    while i < len(tokens):
        token = tokens[i]
        if token == "mem":
            if i + 1 >= len(tokens):
                raise ParseError(f"{where}: mem without address: {text!r}")
            addr = int(tokens[i + 1], 16)
            i += 2
            if i < len(tokens) and tokens[i].startswith("0x"):
                mems.append(("w", addr, tokens[i]))
                i += 1
            else:
                mems.append(("r", addr, None))
        elif re.fullmatch(r"x\d+", token) and i + 1 < len(tokens):
            regs.append((int(token[1:]), int(tokens[i + 1], 16)))
            i += 2
        elif re.fullmatch(r"c\d+_\w+", token) and i + 1 < len(tokens):
            i += 2
        else:
            raise ParseError(f"{where}: unknown field {token!r}: {text!r}")
    return {"priv": int(priv), "pc": int(pc, 16), "insn": int(insn, 16),
            "regs": regs, "mems": mems, "text": text.rstrip()}


def masked(entry):
    insn = entry["insn"]
    funct3 = (insn >> 12) & 7
    return (insn & 0x7F) == 0x73 and funct3 not in (0, 4) and (insn >> 20) in MASKED_CSRS


def is_tohost_store(entry):
    return any(kind == "w" and addr == TOHOST for kind, addr, _ in entry["mems"])


def read_log(lines, name, skip_boot):
    entries = []
    started = not skip_boot
    for number, text in enumerate(lines, 1):
        if not text.strip():
            continue
        if not text.startswith("core"):
            if skip_boot and not started:
                continue
            raise ParseError(f"{name}:{number}: not a commit line: {text.rstrip()!r}")
        entry = parse_line(text, f"{name}:{number}")
        if not started:
            if entry["pc"] < RAM_BASE:
                continue
            started = True
        entry["line"] = number
        entries.append(entry)
        if is_tohost_store(entry):
            break
    return entries


def same(reference, trace):
    if (reference["priv"], reference["pc"], reference["insn"]) != \
       (trace["priv"], trace["pc"], trace["insn"]):
        return False
    if reference["mems"] != trace["mems"]:
        return False
    if masked(reference):
        return [r for r, _ in reference["regs"]] == [r for r, _ in trace["regs"]]
    return reference["regs"] == trace["regs"]


def run_spike(elf, timeout):
    if not os.path.exists(elf):
        raise ParseError(f"{elf} does not exist")
    spike = shutil.which("spike")
    if spike is None:
        raise ParseError("spike is not on PATH")
    command = [spike, f"--isa={SPIKE_ISA}", "--priv=MU", "--pmpregions=0", SPIKE_MEMORY,
               "--log-commits", elf]
    result = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
    return result.returncode, result.stderr.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("trace_log")
    parser.add_argument("--spike-log", help="keep Spike's commit log here")
    parser.add_argument("--timeout", type=int, default=60)
    args = parser.parse_args()

    try:
        code, spike_lines = run_spike(args.elf, args.timeout)
        if args.spike_log:
            with open(args.spike_log, "w") as handle:
                handle.write("\n".join(spike_lines) + "\n")
        reference = read_log(spike_lines, "spike", skip_boot=True)
        with open(args.trace_log) as handle:
            trace = read_log(handle.readlines(), args.trace_log, skip_boot=False)
    except (ParseError, OSError, subprocess.TimeoutExpired, ValueError) as error:
        print(f"COMPARE FAILED: {error}")
        return 1

    if not reference or not is_tohost_store(reference[-1]):
        print("COMPARE FAILED: Spike log has no tohost store")
        return 1

    for index, expected in enumerate(reference):
        if index >= len(trace):
            print(f"COMPARE FAILED: trace ends after {len(trace)} ops, Spike expects\n"
                  f"  {expected['text']}")
            return 1
        if not same(expected, trace[index]):
            print(f"COMPARE FAILED at op {index} (spike line {expected['line']}, "
                  f"trace line {trace[index]['line']})\n"
                  f"  spike: {expected['text']}\n  trace: {trace[index]['text']}")
            return 1
    if len(trace) != len(reference):
        print(f"COMPARE FAILED: trace has {len(trace) - len(reference)} ops past tohost")
        return 1
    if code != 0:
        print(f"COMPARE FAILED: logs agree but Spike exits with {code} (the program fails)")
        return 1
    print(f"COMPARE PASSED: {len(reference)} ops")
    return 0


if __name__ == "__main__":
    sys.exit(main())
