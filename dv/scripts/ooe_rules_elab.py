#!/usr/bin/env python3
import fnmatch
import os
import re
import sys

from ooe_rules_common import Rules

LISTS = {
    "rule_sync_reset": ("async_reset.txt", "flop with an asynchronous reset or set"),
    "rule_clock_edge": ("negedge.txt", "flop or RAM port on the falling edge"),
    "rule_clock_gating": ("clock_nets.txt", "clock that is neither clk nor an ooe_clock_gate output"),
    "rule_no_divide": ("divide.txt", "divide or remainder operator on signals"),
    "rule_no_rtl_assertion": ("assertion.txt", "assertion, cover or print in the RTL body"),
    "rule_no_initial_value": ("memory_init.txt", "memory with an initial value"),
    "rule_bus_prefix": ("top_ports.txt", "top-level port without an s_ or m_ prefix"),
}


def read_list(path):
    with open(path) as handle:
        return [line.strip() for line in handle if line.strip()]


def cell_sources(path):
    """Source lines of the cells in a dump, by cell name."""
    sources = {}
    source = None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words[:2] == ["attribute", "\\src"]:
                source = line.split('"')[1]
            elif words[:1] == ["cell"]:
                sources[words[2]] = source
                source = None
    return sources


def object_name(entry):
    # select -list prints module/object, and flattened names carry dots
    if "/" not in entry:
        raise ValueError("unparsed line: " + entry)
    return entry.split("/", 1)[1]


def memory_rows_and_writes(dump_path):
    rows = {}
    writes = {}
    memory = re.compile(r"^\s*memory( width \d+)?( size (\d+))?( offset -?\d+)? (\S+)$")
    memid = re.compile(r'^\s*parameter \\MEMID "(.*)"$')
    with open(dump_path) as handle:
        for line in handle:
            if line.lstrip().startswith("memory "):
                match = memory.match(line)
                if not match:
                    raise ValueError("unparsed line: " + line.strip())
                name = match.group(5).lstrip("\\")
                rows[name] = int(match.group(3) or 1)
                continue
            match = memid.match(line)
            if match:
                name = match.group(1).replace("\\\\", "\\").lstrip("\\")
                writes[name] = writes.get(name, 0) + 1
    return rows, writes


def main():
    list_dir, waiver_path = sys.argv[1], sys.argv[2]
    rules = Rules(waiver_path)

    for rule, (file_name, what) in LISTS.items():
        try:
            names = [object_name(entry) for entry in read_list(os.path.join(list_dir, file_name))]
            dump = os.path.join(list_dir, file_name.replace(".txt", ".dump"))
            sources = cell_sources(dump) if os.path.exists(dump) else {}
        except (OSError, ValueError, IndexError) as error:
            rules.broken(rule, str(error))
            continue
        rules.judge(rule, ["%s: %s" % (sources.get(name) or name, what) for name in names], names)

    # A flop or a flop array outside the RAM wrappers is named *_reg.
    try:
        flops = [object_name(entry) for entry in read_list(os.path.join(list_dir, "flop_names.txt"))]
        arrays = [object_name(entry) for entry in read_list(os.path.join(list_dir, "memories.txt"))]
        rows, writes = memory_rows_and_writes(os.path.join(list_dir, "memory_writes.txt"))
    except (OSError, ValueError) as error:
        rules.broken("rule_register_names", str(error))
        rules.broken("rule_ram_wrappers", str(error))
    else:
        names = flops + [name for name in arrays if not fnmatch.fnmatchcase(name, "*_reg")]
        rules.judge("rule_register_names", ["%s: register not named *_reg" % name for name in names], names)

        # Every row of a flop array has its own write port (its reset or row
        # update), which a RAM cannot have. An array with fewer write ports
        # than rows is read and written like a RAM and belongs in a wrapper.
        names = []
        problems = []
        for name in arrays:
            if name not in rows:
                problems.append("%s: memory missing from the dump" % name)
                names.append(name)
            elif writes.get(name, 0) < rows[name]:
                problems.append("%s: %d rows and %d write ports outside the RAM wrappers"
                                % (name, rows[name], writes.get(name, 0)))
                names.append(name)
        rules.judge("rule_ram_wrappers", problems, names)

    return rules.finish("rule_waivers_elab")


if __name__ == "__main__":
    sys.exit(main())
