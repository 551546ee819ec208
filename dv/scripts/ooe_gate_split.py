#!/usr/bin/env python3
import argparse
import os
import re
import sys

MODULE_RE = re.compile(r"^module\s+([A-Za-z_][\w$]*)", re.M)
INSTANCE_RE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)


def fail(message):
    sys.exit(f"ooe_gate_split: {message}")


def write_if_changed(path, text):
    # An unchanged unit keeps its time stamp, so its library is not rebuilt.
    try:
        with open(path) as handle:
            if handle.read() == text:
                return
    except OSError:
        pass
    with open(path, "w") as handle:
        handle.write(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True, help="folder for one file per module")
    parser.add_argument("--deps", required=True, help="make fragment with the unit order and children")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        text = handle.read()

    # SPLIT BY MODULE
    # A module's text runs from the end of the previous module, so the
    # attributes that Yosys writes ahead of it stay with it.
    modules = {}
    start = 0
    for end in re.finditer(r"^endmodule\b.*$", text, re.M):
        body = text[start:end.end()].lstrip("\n") + "\n"
        start = end.end()
        match = MODULE_RE.search(body)
        if not match:
            fail(f"endmodule without a module near offset {end.start()}")
        if match.group(1) in modules:
            fail(f"module {match.group(1)} is defined twice")
        modules[match.group(1)] = body
    if MODULE_RE.search(text, start):
        fail("the last module has no endmodule")
    if args.top not in modules:
        fail(f"top module {args.top} is not in {args.netlist}")

    os.makedirs(args.out, exist_ok=True)
    for name, body in modules.items():
        write_if_changed(os.path.join(args.out, f"{name}.v"), body)

    # CHILDREN OF EACH UNIT
    children = {}
    for name, body in modules.items():
        types = {match.group(1) for match in INSTANCE_RE.finditer(body)}
        children[name] = sorted(types & (set(modules) - {name}))

    # Children come before their parents, so each library is built after the
    # wrappers that it reads.
    order = []
    state = {}

    def visit(name):
        if state.get(name) == "done":
            return
        if state.get(name) == "open":
            fail(f"module {name} instantiates itself")
        state[name] = "open"
        for child in children[name]:
            visit(child)
        state[name] = "done"
        order.append(name)

    visit(args.top)
    units = [name for name in order if name != args.top]
    unused = sorted(set(modules) - set(order))
    if unused:
        fail(f"modules outside {args.top}: {' '.join(unused)}")

    lines = [f"GATE_UNIT_MODULES := {' '.join(units)}"]
    for name in units:
        if children[name]:
            lines.append(f"GATE_CHILDREN_{name} := {' '.join(children[name])}")
            lines.append(f"$(GATE_LIBS)/{name}.stamp: "
                         + " ".join(f"$(GATE_LIBS)/{child}.stamp" for child in children[name]))
    write_if_changed(args.deps, "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
