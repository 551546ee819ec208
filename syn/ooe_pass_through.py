#!/usr/bin/env python3
import argparse
import json
import sys


def fail(message):
    sys.exit(f"ooe_pass_through: {message}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--json", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--boxes", required=True, help="file with one black-box instance a line")
    parser.add_argument("--separator", default="_")
    args = parser.parse_args()

    with open(args.json) as handle:
        design = json.load(handle)
    if args.top not in design["modules"]:
        fail(f"no module {args.top} in {args.json}")
    module = design["modules"][args.top]
    with open(args.boxes) as handle:
        boxes = {line.strip() for line in handle if line.strip()}
    missing = boxes - set(module["cells"])
    if missing:
        fail(f"black-box instances not found: {' '.join(sorted(missing))}")

    # NETS OF THE OWN LOGIC
    # Bits are numbered by net, so every alias of a net carries one number.
    # Constants are strings and always stay on a port.
    own_nets = set()
    box_nets = set()
    for name, cell in module["cells"].items():
        for pin, bits in cell["connections"].items():
            nets = {bit for bit in bits if isinstance(bit, int)}
            if name not in boxes:
                own_nets |= nets
            elif pin != "clk":
                box_nets |= nets
    passing = box_nets - own_nets

    # PORTS TO DROP
    # A black-box pin becomes the port <instance><separator><pin>, and a port
    # of the parent on a passing net goes as well.
    offsets = {name: entry.get("offset", 0) for name, entry in module["netnames"].items()}
    drops = []
    for name, port in module["ports"].items():
        bits = [index + offsets.get(name, 0) for index, bit in enumerate(port["bits"]) if bit in passing]
        if bits:
            drops.append((name, len(port["bits"]), bits))
    for name in sorted(boxes):
        for pin, bits in module["cells"][name]["connections"].items():
            if pin == "clk":
                continue
            dropped = [index for index, bit in enumerate(bits) if bit in passing]
            if dropped:
                drops.append((f"{name}{args.separator}{pin}", len(bits), dropped))

    for name, width, bits in drops:
        print(f"{name}\t{'all' if len(bits) == width else ' '.join(map(str, bits))}")
    dropped_bits = sum(len(bits) for _, _, bits in drops)
    print(f"ooe_pass_through: {len(passing)} passing nets, {dropped_bits} port bits dropped", file=sys.stderr)


if __name__ == "__main__":
    main()
