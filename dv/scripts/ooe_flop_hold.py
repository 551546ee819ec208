#!/usr/bin/env python3

import argparse
import json
import os
import re
import sys

TOP = "ooe_core"
FREE_CLOCK = "\\clk"
REQUIRED = 90.0
STATES = ("wfi", "stall")

PLAIN_LIST = os.path.join(os.path.dirname(os.path.abspath(__file__)), "ooe_flop_hold_plain.txt")

ENABLE_FLOPS = {"$dffe", "$sdffe", "$sdffce"}
PLAIN_FLOPS = {"$dff", "$sdff"}
MEMORIES = {"$mem_v2"}
IGNORED = {"$dlatch"}


# ---------------------------------------------------------------------------
# RTLIL
# ---------------------------------------------------------------------------
def parameter_value(text):
    text = text.strip()
    if "'" in text:
        width, bits = text.split("'", 1)
        return int(bits.replace("x", "0").replace("z", "0") or "0", 2)
    return int(text)


def read_cells(lines, start, stop):
    cells = []
    index = start
    while index < stop:
        words = lines[index].split()
        if len(words) >= 3 and words[0] == "cell":
            cell = {"type": words[1], "name": words[2], "params": {}, "conns": {}}
            index += 1
            while lines[index].strip() != "end":
                fields = lines[index].strip().split(None, 2)
                if fields[0] == "parameter":
                    cell["params"][fields[1]] = fields[2] if len(fields) > 2 else ""
                elif fields[0] == "connect":
                    cell["conns"][fields[1]] = fields[2]
                index += 1
            cells.append(cell)
        index += 1
    return cells


def top_module_span(lines):
    start = None
    for index, line in enumerate(lines):
        if line.startswith("module ") and line.split()[1] == "\\" + TOP:
            start = index
        elif start is not None and line.rstrip() == "end":
            return start, index
    sys.exit(f"flop_hold: module {TOP} not found in the RTLIL")


def public_name(signal):
    for match in re.finditer(r"\\(\S+)", signal):
        return match.group(1)
    return None


def place(cell):
    if cell["params"].get("\\MEMID"):
        name = cell["params"]["\\MEMID"].strip('"').lstrip("\\")
    else:
        name = public_name(cell["conns"].get("\\Q", ""))
    if name is None:
        parts = re.findall(r"\\([A-Za-z_][A-Za-z0-9_]*)\.", cell["name"])
        name = ".".join(parts + ["(unnamed)"])
    path, _, register = name.rpartition(".")
    return path or "(top)", register


def group_name(entry):
    name = re.sub(r"\[\d+\]", "[*]", entry["path"] + "." + entry["register"])
    return re.sub(r"\[\*\]$", "", name)


def read_plain_list(path):
    reasons = {}
    for number, line in enumerate(open(path), 1):
        if not line.strip():
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"flop_hold: {path}:{number}: a group needs a reason")
        reasons[fields[0]] = fields[1].strip()
    return reasons


# A flop with no enable of its own on clk or the engine gate must be listed
# with its reason. Flops behind a gate of their own hold with that gate.
def check_plain(flops, gates, path):
    groups = {}
    for flop in flops:
        if flop["kind"] not in PLAIN_FLOPS or not flop["bits"]:
            continue
        if flop["domain"] >= 0 and gates[flop["domain"]]["parent"] >= 0:
            continue
        name = group_name(flop)
        groups[name] = groups.get(name, 0) + flop["bits"]
    reasons = read_plain_list(path)
    unlisted = sorted(name for name in groups if name not in reasons)
    for name in sorted(groups, key=lambda name: -groups[name]):
        state = "listed" if name in reasons else "NOT LISTED"
        print(f"flop_hold: no enable, {groups[name]} bits, {state}: {name}")
    for name in sorted(set(reasons) - set(groups)):
        print(f"flop_hold: listed group not in the netlist: {name}")
    print(f"flop_hold: {sum(groups.values())} bits in {len(groups)} groups without an enable, "
          f"{len(unlisted)} groups not listed in {path}")
    return not unlisted


def probe(args):
    lines = open(args.rtlil).read().splitlines()
    start, stop = top_module_span(lines)
    cells = read_cells(lines, start, stop)

    gates = []
    flops = []
    added = []
    unknown = {}
    for cell in cells:
        kind = cell["type"]
        if kind == "\\ooe_clock_gate":
            index = len(gates)
            gates.append({"clock": cell["conns"]["\\gated_clk"].strip(), "source": cell["conns"]["\\clk"].strip(),
                          "name": cell["name"]})
            enable = "{ %s %s }" % (cell["conns"]["\\enable"], cell["conns"].get("\\test_enable", "1'0"))
            added.append(f"  wire width 2 \\flop_hold_gate_{index}")
            added.append(f"  connect \\flop_hold_gate_{index} {enable}")
        elif kind.startswith("$") and ("dff" in kind or kind in MEMORIES or "latch" in kind or kind == "$sr"):
            if kind not in ENABLE_FLOPS | PLAIN_FLOPS | MEMORIES | IGNORED:
                unknown[kind] = unknown.get(kind, 0) + 1

    # A gate fed by another gate's clock runs only while both are enabled.
    for gate in gates:
        parents = [number for number, other in enumerate(gates) if other["clock"] == gate["source"]]
        if gate["source"] != FREE_CLOCK and not parents:
            sys.exit(f"flop_hold: clock gate {gate['name']} is fed by {gate['source']}")
        gate["parent"] = parents[0] if parents else -1

    for cell in cells:
        kind = cell["type"]
        if kind not in ENABLE_FLOPS | PLAIN_FLOPS | MEMORIES:
            continue
        index = len(flops)
        path, register = place(cell)
        entry = {"path": path, "register": register, "kind": kind}
        if kind in MEMORIES:
            width = parameter_value(cell["params"]["\\WIDTH"])
            size = parameter_value(cell["params"]["\\SIZE"])
            ports = parameter_value(cell["params"]["\\WR_PORTS"])
            entry.update(bits=width * size, enable_width=width * ports, polarity=1)
            clock = cell["conns"].get("\\WR_CLK", FREE_CLOCK).strip()
            clocked = cell["params"].get("\\WR_CLK_ENABLE", "0'0").split("'")[-1]
            if ports == 0 or "1" not in clocked:
                entry.update(bits=0)
            elif "0" in clocked:
                sys.exit(f"flop_hold: memory {cell['name']} mixes clocked and unclocked write ports")
            elif ports > 1:
                clocks = set(re.findall(r"\\\S+", clock))
                clock = clocks.pop() if len(clocks) == 1 else clock
            enable = cell["conns"].get("\\WR_EN", "")
        else:
            width = parameter_value(cell["params"]["\\WIDTH"])
            entry.update(bits=width)
            clock = cell["conns"]["\\CLK"].strip()
            if parameter_value(cell["params"].get("\\CLK_POLARITY", "1")) != 1:
                sys.exit(f"flop_hold: falling-edge flop {cell['name']}")
            if kind in ENABLE_FLOPS:
                entry.update(enable_width=1, polarity=parameter_value(cell["params"]["\\EN_POLARITY"]))
                enable = cell["conns"]["\\EN"]
            else:
                entry.update(enable_width=0)
                enable = None
        if clock == FREE_CLOCK:
            entry["domain"] = -1
        else:
            match = [number for number, gate in enumerate(gates) if gate["clock"].strip() == clock]
            if not match:
                sys.exit(f"flop_hold: {cell['name']} is clocked by {clock}, which is neither clk nor a clock gate")
            entry["domain"] = match[0]
        if enable is not None and entry["bits"]:
            added.append(f"  wire width {entry['enable_width']} \\flop_hold_en_{index}")
            added.append(f"  connect \\flop_hold_en_{index} {enable}")
        flops.append(entry)

    if unknown:
        sys.exit(f"flop_hold: storage cells the count does not cover: {unknown}")

    total = sum(flop["bits"] for flop in flops)
    gated = sum(flop["bits"] for flop in flops if flop["domain"] >= 0)
    enabled = sum(flop["bits"] for flop in flops if flop["enable_width"])
    print(f"flop_hold: {len(flops)} storage cells, {total} bits, {enabled} with an enable, "
          f"{gated} on {len(gates)} gated clocks")
    # Nothing is written on a failure, so a later make runs the check again.
    if not check_plain(flops, gates, args.plain):
        sys.exit("flop_hold: FAIL, a register without an enable is not in the list")

    lines[stop:stop] = added
    open(args.out, "w").write("\n".join(lines) + "\n")
    json.dump({"gates": gates, "flops": flops}, open(args.table, "w"), indent=1)


# ---------------------------------------------------------------------------
# MONITOR
# ---------------------------------------------------------------------------
def monitor_text(table):
    flops = table["flops"]
    gates = table["gates"]
    count = len(flops)
    text = []
    add = text.append
    add("")
    add("  // FLOP-HOLD COUNT")
    add(f"  longint unsigned flop_hold_cycles[2];")
    add(f"  longint unsigned flop_hold_gate_bits[2];")
    add(f"  longint unsigned flop_hold_enable_bits[2];")
    add(f"  longint unsigned flop_hold_gated_low_bits[2];")
    add(f"  longint unsigned flop_hold_load_bits[2][{count}];")
    for number, gate in enumerate(gates):
        parent = f" && flop_hold_on_{gate['parent']}" if gate["parent"] >= 0 else ""
        add(f"  wire flop_hold_on_{number} = (flop_hold_gate_{number} != 2'b00){parent};")
    add("  integer flop_hold_reads;")
    add("  integer flop_hold_state;")
    add("  integer flop_hold_index;")
    add("  initial begin")
    add("    for (flop_hold_index = 0; flop_hold_index < 2; flop_hold_index = flop_hold_index + 1) begin")
    add("      flop_hold_cycles[flop_hold_index] = 0;")
    add("      flop_hold_gate_bits[flop_hold_index] = 0;")
    add("      flop_hold_enable_bits[flop_hold_index] = 0;")
    add("      flop_hold_gated_low_bits[flop_hold_index] = 0;")
    add("    end")
    add(f"    for (flop_hold_index = 0; flop_hold_index < {count}; flop_hold_index = flop_hold_index + 1) begin")
    add("      flop_hold_load_bits[0][flop_hold_index] = 0;")
    add("      flop_hold_load_bits[1][flop_hold_index] = 0;")
    add("    end")
    add("    flop_hold_reads = 0;")
    add("  end")
    add("")
    add("  always @(posedge clk) begin")
    add("    if (!rst_n) flop_hold_reads = 0;")
    add("    else flop_hold_reads = flop_hold_reads + ((m_axi_arvalid && m_axi_arready) ? 1 : 0)")
    add("        - ((m_axi_rvalid && m_axi_rready && m_axi_rlast) ? 1 : 0);")
    add("  end")
    add("")
    add("  always @(posedge clk) begin")
    add("    flop_hold_state = -1;")
    add("    if (rst_n && sleep) flop_hold_state = 0;")
    add("    else if (rst_n && flop_hold_reads > 0 && m_trace_valid == 0 &&")
    add("             (s_dispatch_valid & s_dispatch_ready) == 0) flop_hold_state = 1;")
    add("    if (flop_hold_state >= 0) begin")
    add("      flop_hold_cycles[flop_hold_state] += 1;")
    for index, flop in enumerate(flops):
        bits = flop["bits"]
        if bits == 0:
            continue
        if flop["domain"] >= 0:
            add(f"      if (!flop_hold_on_{flop['domain']}) begin")
            add(f"        flop_hold_gate_bits[flop_hold_state] += {bits};")
            if flop["kind"] in MEMORIES:
                add(f"        flop_hold_gated_low_bits[flop_hold_state] += {bits} - $countones(flop_hold_en_{index});")
            elif flop["enable_width"]:
                add(f"        if (flop_hold_en_{index} != 1'b{flop['polarity']}) flop_hold_gated_low_bits[flop_hold_state] += {bits};")
            add("      end")
            add("      else")
        if flop["kind"] in MEMORIES:
            add("      begin")
            add(f"        flop_hold_load_bits[flop_hold_state][{index}] += $countones(flop_hold_en_{index});")
            add(f"        flop_hold_enable_bits[flop_hold_state] += {bits} - $countones(flop_hold_en_{index});")
            add("      end")
        elif flop["enable_width"]:
            add(f"      if (flop_hold_en_{index} != 1'b{flop['polarity']}) flop_hold_enable_bits[flop_hold_state] += {bits};")
            add(f"      else flop_hold_load_bits[flop_hold_state][{index}] += {bits};")
        else:
            add(f"      flop_hold_load_bits[flop_hold_state][{index}] += {bits};")
    add("    end")
    add("  end")
    add("")
    add("  final begin")
    add("    for (flop_hold_index = 0; flop_hold_index < 2; flop_hold_index = flop_hold_index + 1)")
    add('      $display("flop_hold: state %0d cycles %0d gate_bits %0d enable_bits %0d gated_low_bits %0d",')
    add("               flop_hold_index, flop_hold_cycles[flop_hold_index], flop_hold_gate_bits[flop_hold_index],")
    add("               flop_hold_enable_bits[flop_hold_index], flop_hold_gated_low_bits[flop_hold_index]);")
    add(f"    for (flop_hold_index = 0; flop_hold_index < {count}; flop_hold_index = flop_hold_index + 1) begin")
    add("      if (flop_hold_load_bits[0][flop_hold_index] != 0 || flop_hold_load_bits[1][flop_hold_index] != 0)")
    add('        $display("flop_hold_load: %0d %0d %0d", flop_hold_index, flop_hold_load_bits[0][flop_hold_index],')
    add("                 flop_hold_load_bits[1][flop_hold_index]);")
    add("    end")
    add("  end")
    return "\n".join(text) + "\n"


def netlist(args):
    table = json.load(open(args.table))
    text = open(args.netlist).read()
    match = re.search(r"^module\s+\\?%s\s*\(" % TOP, text, re.M)
    if not match:
        sys.exit(f"flop_hold: module {TOP} not found in the netlist")
    end = text.find("\nendmodule", match.end())
    text = text[:end] + "\n" + monitor_text(table) + text[end:]
    open(args.out, "w").write(text)


# ---------------------------------------------------------------------------
# REPORT
# ---------------------------------------------------------------------------
def read_runs(paths, state):
    cycles = gate = enable = gated_low = 0
    loads = {}
    failed = []
    for path in paths:
        passed = False
        for line in open(path):
            words = line.split()
            if line.startswith("flop_hold: state") and STATES[int(words[2])] == state:
                cycles += int(words[4])
                gate += int(words[6])
                enable += int(words[8])
                gated_low += int(words[10])
            elif line.startswith("flop_hold_load:"):
                number = int(words[1])
                loads[number] = loads.get(number, 0) + int(words[2 + STATES.index(state)])
            elif "TEST PASSED" in line:
                passed = True
        if not passed:
            failed.append(path)
    return cycles, gate, enable, gated_low, loads, failed


def report(args):
    table = json.load(open(args.table))
    flops = table["flops"]
    total = sum(flop["bits"] for flop in flops)
    failed = False
    print(f"flop-hold: {total} flop and memory bits, "
          f"{sum(f['bits'] for f in flops if f['domain'] >= 0)} on gated clocks")
    for state, paths in (("wfi", args.wfi), ("stall", args.stall)):
        try:
            cycles, gate, enable, gated_low, loads, broken = read_runs(paths, state)
        except OSError as error:
            print(f"flop-hold {state}: FAIL, {error}")
            failed = True
            continue
        if cycles == 0:
            print(f"flop-hold {state}: FAIL, no cycle in this state")
            failed = True
            continue
        scale = 100.0 / (cycles * total)
        percent = (gate + enable) * scale
        # A run that fails its own checks gives a figure that is printed but never passes.
        if broken:
            verdict = "FAIL, the run did not pass: " + " ".join(broken)
        elif percent < REQUIRED:
            verdict = f"FAIL, at least {REQUIRED:.0f}% required"
        else:
            verdict = f"PASS, at least {REQUIRED:.0f}% required"
        failed |= verdict.startswith("FAIL")
        print(f"flop-hold {state}: {percent:.1f}% of bits hold ({verdict}), "
              f"{cycles} cycles, {gate * scale:.1f}% by a stopped clock and {enable * scale:.1f}% by an enable")
        if gate:
            print(f"  {state}: counted by enables alone, {(enable + gated_low) * scale:.1f}% of bits would hold")
        groups = {}
        registers = {}
        for number, bits in loads.items():
            flop = flops[number]
            groups[flop["path"]] = groups.get(flop["path"], 0) + bits
            key = flop["path"] + "." + re.sub(r"\[\d+\]$", "", flop["register"])
            registers[key] = registers.get(key, 0) + bits
        for name, bits in sorted(groups.items(), key=lambda item: -item[1])[:args.top]:
            if bits:
                print(f"  {state} group {name}: {bits * scale:.2f}% of bits load, {bits / cycles:.0f} bits a cycle")
        for name, bits in sorted(registers.items(), key=lambda item: -item[1])[:args.top]:
            if bits:
                print(f"  {state} register {name}: {bits / cycles:.0f} bits a cycle")
    sys.exit(1 if failed else 0)


def main():
    parser = argparse.ArgumentParser(description="Flop-hold count on the word-level netlist of ooe_core")
    commands = parser.add_subparsers(dest="command", required=True)
    step = commands.add_parser("probe")
    step.add_argument("rtlil")
    step.add_argument("--out", required=True)
    step.add_argument("--table", required=True)
    step.add_argument("--plain", default=PLAIN_LIST)
    step = commands.add_parser("netlist")
    step.add_argument("netlist")
    step.add_argument("--table", required=True)
    step.add_argument("--out", required=True)
    step = commands.add_parser("report")
    step.add_argument("--table", required=True)
    step.add_argument("--wfi", nargs="+", required=True)
    step.add_argument("--stall", nargs="+", required=True)
    step.add_argument("--top", type=int, default=10)
    args = parser.parse_args()
    {"probe": probe, "netlist": netlist, "report": report}[args.command](args)


if __name__ == "__main__":
    main()
