#!/usr/bin/env python3
import argparse
import re
import sys

MODULE_RE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)", re.M)
INSTANCE_RE = re.compile(r"^([ \t]*)(?:([A-Za-z_][\w$]*)\s+#\(|\\\$paramod\\(\S+))", re.M)
PLAIN_RE = re.compile(r"^[ \t]*(ooe_\w+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
NUMBER_RE = re.compile(r"^(\d+)?'(s?)([bdhBDH])([0-9a-fA-F_]+)$")
BASES = {"b": 2, "d": 10, "h": 16}


def fail(message):
    sys.exit(f"ooe_link_units: {message}")


def read_units(path, skip):
    units = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#") or fields[0] in skip:
                continue
            if len(fields) < 5:
                fail(f"{path}: unit line with fewer than five fields: {line.strip()}")
            params = {}
            if fields[3] != "-":
                for pair in fields[3].split(","):
                    name, value = pair.split("=")
                    params[name] = int(value)
            units.append({"name": fields[0], "top": fields[1], "params": params})
    return units


def value_of(text):
    text = text.strip()
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    match = NUMBER_RE.match(text)
    if not match:
        return text
    size, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), BASES[base.lower()])
    if signed and size and value >> (int(size) - 1):
        value -= 1 << int(size)
    return value


def parameters_of(text):
    return {name: value_of(value) for name, value in re.findall(r"\.(\w+)\s*\(([^()]*)\)", text)}


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    fail("unbalanced parameter list")


def resolve(module, params, units, where):
    candidates = [unit for unit in units if unit["top"] == module]
    if not candidates:
        return None
    matches = [unit for unit in candidates
               if all(params.get(name) == value for name, value in unit["params"].items())]
    if len(matches) != 1:
        fail(f"{where}: {module} with {params} matches {len(matches)} units "
             f"of {[unit['name'] for unit in candidates]}")
    return matches[0]


def rewrite(text, units, shared, where, instances):
    out = []
    position = 0
    for match in INSTANCE_RE.finditer(text):
        if match.start() < position or match.group(2) == "module":
            continue
        if match.group(2):
            module = match.group(2)
            end = closing(text, match.end() - 1) + 1
            params = parameters_of(text[match.end():end - 1])
        else:
            module, *pairs = match.group(3).split("\\")
            end = match.end()
            params = {name: value_of(value) for name, value in (pair.split("=", 1) for pair in pairs)}
        unit = resolve(module, params, units, where)
        if unit is None and match.group(3):
            fail(f"{where}: black box {module} is not the top of any unit")
        if unit is None:
            continue
        name = f"ooe_{unit['name']}" if module in shared else module
        instance = text[end:].split(None, 1)[0]
        instances.append((where, instance, unit["name"]))
        out.append(text[position:match.start()])
        out.append(f"{match.group(1)}{name}")
        position = end
    out.append(text[position:])

    # A black box without parameters keeps its module name, and is mapped to
    # the one unit with that top.
    for match in PLAIN_RE.finditer(text):
        candidates = [unit for unit in units if unit["top"] == match.group(1)]
        if not candidates:
            continue
        if len(candidates) != 1:
            fail(f"{where}: {match.group(1)} without parameters matches units "
                 f"{[unit['name'] for unit in candidates]}")
        instances.append((where, match.group(2), candidates[0]["name"]))
    return "".join(out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True, help="netlist of the top with the units black-boxed")
    parser.add_argument("--skip", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    parser.add_argument("--map", required=True)
    parser.add_argument("--allow-missing", action="store_true",
                        help="leave a unit without a netlist undefined, for a partial timing run")
    args = parser.parse_args()

    # Each unit is synthesized with its own parameters, so a module that
    # several units share (the issue-queue parts and the VIQ) is written under
    # one name by each of them. Such a unit's module is renamed ooe_<unit>, and
    # a black-box instance is pointed at the unit whose parameters it carries.
    # Parameter lists are dropped, because the defining netlists have none.
    units = read_units(args.units, set(args.skip))
    tops = [unit["top"] for unit in units]
    shared = {top for top in tops if tops.count(top) > 1}
    instances = []
    missing = []

    with open(args.out, "w") as out:
        for unit in units + [None]:
            if unit is None:
                path, where = args.top, "top"
            else:
                path = f"{args.build}/{unit['name']}/results/asap7/{unit['name']}/base/1_2_yosys.v"
                where = unit["name"]
            try:
                with open(path) as handle:
                    text = handle.read()
            except OSError:
                if unit is None or not args.allow_missing:
                    fail(f"netlist {path} is missing")
                missing.append(unit["name"])
                continue
            if unit is not None and unit["top"] in shared:
                text, count = re.subn(rf"^module\s+{unit['top']}\b", f"module ooe_{unit['name']}",
                                      text, flags=re.M)
                if count != 1:
                    fail(f"{path}: module {unit['top']} defined {count} times")
            out.write(rewrite(text, units, shared, where, instances))
            out.write("\n")

    with open(args.map, "w") as handle:
        for where, instance, unit in instances:
            handle.write(f"{where:16s} {instance:40s} {unit}\n")
        for unit in missing:
            handle.write(f"missing {unit}\n")


if __name__ == "__main__":
    main()
