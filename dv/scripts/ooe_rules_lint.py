#!/usr/bin/env python3
import bisect
import fnmatch
import json
import os
import re
import subprocess
import sys
import unicodedata

from ooe_rules_common import Rules

CORE_LIST = "rtl/ooe_core.f"

# The specification splits a module past about 600 lines of logic. A line of
# logic carries a token outside the port and named-connection lists.
MODULE_LINES = 600

VERIBLE_RULES = {
    "module-filename": "rule_one_module_per_file",
    "one-module-per-file": "rule_one_module_per_file",
    "module-port": "rule_named_connections",
    "module-parameter": "rule_named_connections",
    "forbid-defparam": "rule_named_connections",
}

# Folders that dv/tests may hold
TEST_INPUT_FOLDERS = ("cases", "fixtures")

# Netlists, layouts, waveforms, logs, PDK views, reference documents and
# languages that the project does not use
BANNED_FILES = ("*.vcd", "*.fst", "*.fsdb", "*.vpd", "*.wlf", "*.ghw", "*.saif", "*.gds", "*.gds2",
                "*.gdsii", "*.oas", "*.def", "*.odb", "*.spef", "*.sdf", "*.lib", "*.lef", "*.db",
                "*.log", "*.pdf", "*.vhd", "*.vhdl", "*.scala", "*.vg")

# Folders of the Verilog sources, so that a netlist elsewhere is found
SOURCE_FOLDERS = ("rtl/", "dv/", "formal/")

SDC_EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
                  "set_disable_timing", "set_case_analysis", "set_clock_groups",
                  "set_max_time_borrow")


class ToolError(Exception):
    pass


def run(command, ok_codes=(0,), env=None):
    try:
        result = subprocess.run(command, capture_output=True, text=True, env=env)
    except OSError as error:
        raise ToolError("%s: %s" % (command[0], error))
    if result.returncode not in ok_codes:
        lines = (result.stderr or result.stdout).strip().splitlines()
        raise ToolError("%s exited with %d: %s" % (command[0], result.returncode,
                                                   lines[-1] if lines else "no output"))
    return result


def tracked(*patterns):
    return run(["git", "ls-files", "--"] + list(patterns)).stdout.split()


def line_starts(text):
    starts = [0]
    for index, char in enumerate(text):
        if char == "\n":
            starts.append(index + 1)
    return starts


def tokens_by_file(files, raw):
    """Verible tokens of each file, with 1-based line numbers."""
    option = "--printrawtokens" if raw else "--printtokens"
    result = run(["verible-verilog-syntax", "--export_json", option] + files, ok_codes=(0, 1))
    trees = json.loads(result.stdout)
    tokens = {}
    for name in files:
        entry = trees.get(name)
        if entry is None or "errors" in entry:
            raise ToolError("verible-verilog-syntax could not parse " + name)
        with open(name, encoding="utf-8") as handle:
            starts = line_starts(handle.read())
        key = "rawtokens" if raw else "tokens"
        tokens[name] = [dict(token, line=bisect.bisect_right(starts, token["start"]))
                        for token in entry[key]]
    return tokens


# VERIBLE RULES
def check_verible(rules, rtl_sources):
    names = ",".join(VERIBLE_RULES)
    result = run(["verible-verilog-lint", "--ruleset=none", "--rules=" + names] + rtl_sources,
                 ok_codes=(0, 1))
    found = {rule: [] for rule in set(VERIBLE_RULES.values())}
    pattern = re.compile(r"^(\S+?):(\d+):[\d:-]+ (.*) \[([a-z-]+)\]$")
    for line in (result.stdout + result.stderr).splitlines():
        match = pattern.match(line)
        if not match or match.group(4) not in VERIBLE_RULES:
            raise ToolError("unparsed verible-verilog-lint line: " + line)
        found[VERIBLE_RULES[match.group(4)]].append(
            ("%s:%s: %s" % match.group(1, 2, 3), "%s:%s" % match.group(1, 2)))
    if result.returncode and not any(found.values()):
        raise ToolError("verible-verilog-lint failed without a finding")
    for rule in sorted(found):
        rules.judge(rule, [item[0] for item in found[rule]], [item[1] for item in found[rule]])


# VERILOG-2005
def check_verilog2005(rules, rtl_files):
    # Icarus parses every file and elaborates the clock gate alone, which is
    # enough to report SystemVerilog syntax and is far faster than the engine.
    result = run(["iverilog", "-g2005", "-tnull", "-I", "rtl/include", "-s", "ooe_clock_gate"]
                 + rtl_files, ok_codes=(0, 1, 2, 3, 4, 5, 6, 7, 8, 9))
    problems = []
    objects = []
    for line in (result.stdout + result.stderr).splitlines():
        match = re.match(r"^(\S+?):(\d+): (.*)$", line)
        if not match:
            raise ToolError("unparsed iverilog line: " + line)
        problems.append(line)
        objects.append("%s:%s" % match.group(1, 2))
    if result.returncode and not problems:
        raise ToolError("iverilog exited with %d" % result.returncode)
    rules.judge("rule_verilog2005", problems, objects)


# MODULE NAMES
def check_module_prefix(rules, tokens):
    problems = []
    objects = []
    for name, stream in tokens.items():
        for index, token in enumerate(stream[:-1]):
            if token["tag"] in ("module", "interface", "package", "program", "macromodule"):
                following = stream[index + 1]
                if following["tag"] == "SymbolIdentifier" and not following["text"].startswith("ooe_"):
                    problems.append("%s:%d: %s %s" % (name, token["line"], token["tag"], following["text"]))
                    objects.append(following["text"])
    rules.judge("rule_module_prefix", problems, objects)


# ONE PORT OR STATEMENT PER LINE, MODULE SIZE
def check_layout(rules, tokens):
    problems = []
    objects = []
    large = []
    for name, stream in tokens.items():
        depth = 0
        lists = []  # (depth, kind) of the open port and connection lists
        statement_lines = set()
        logic_lines = set()
        declaration = None
        previous = None
        for index, token in enumerate(stream):
            tag = token["tag"]
            following = stream[index + 1] if index + 1 < len(stream) else None
            if not any(kind for _, kind in lists) and tag not in ("(", ")", ";"):
                logic_lines.add(token["line"])
            if tag == "(":
                depth += 1
                kind = None
                if previous and previous["tag"] != "#" and following and following["tag"] == ".":
                    kind = "connection"
                elif previous and previous["tag"] in (")", "SymbolIdentifier") and header_open(stream, index):
                    kind = "port"
                lists.append((depth, kind))
            elif tag == ")":
                if lists and lists[-1][0] == depth:
                    lists.pop()
                depth -= 1
            elif tag == "," and lists and lists[-1][0] == depth and lists[-1][1] and following \
                    and following["line"] == token["line"]:
                problems.append("%s:%d: two %ss on one line" % (name, token["line"], lists[-1][1]))
                objects.append("%s:%d" % (name, token["line"]))
            elif depth == 0 and tag in ("input", "output", "inout"):
                declaration = token
            elif depth == 0 and tag == "," and declaration:
                problems.append("%s:%d: two ports in one declaration" % (name, token["line"]))
                objects.append("%s:%d" % (name, token["line"]))
                declaration = None
            elif depth == 0 and tag == ";":
                declaration = None
                if token["line"] in statement_lines:
                    problems.append("%s:%d: two statements on one line" % (name, token["line"]))
                    objects.append("%s:%d" % (name, token["line"]))
                statement_lines.add(token["line"])
            previous = token
        if len(logic_lines) > MODULE_LINES:
            large.append((name, len(logic_lines)))
    rules.judge("rule_one_per_line", problems, objects)
    rules.judge("rule_module_size", ["%s: %d lines of logic, more than %d" % (name, lines, MODULE_LINES)
                                     for name, lines in large], [name for name, _ in large])


def header_open(stream, index):
    """True when the parenthesis at index opens a module's port list."""
    position = index - 1
    depth = 0
    while position >= 0:
        tag = stream[position]["tag"]
        if tag == ")":
            depth += 1
        elif tag == "(":
            depth -= 1
        elif depth == 0 and tag in (";", "endmodule", "begin", "end"):
            return False
        elif depth == 0 and tag == "module":
            return True
        position -= 1
    return False


# WAIVER REASONS
def check_waiver_reasons(rules, raw_tokens, config_files):
    # A lint or coverage pragma needs a plain comment on its own line, on the
    # line above or below it, or at the end of the line below it.
    pragma = re.compile(r"(verilator|slang)\s+(lint_off|coverage_off|diagnostic)")
    problems = []
    objects = []
    for name, stream in raw_tokens.items():
        comments = {}
        for token in stream:
            if token["tag"] in ("TK_EOL_COMMENT", "TK_COMMENT_BLOCK"):
                comments.setdefault(token["line"], []).append(token["text"])
        for line, texts in comments.items():
            if not any(pragma.search(text) for text in texts):
                continue
            near = [text for number in (line - 1, line, line + 1) for text in comments.get(number, [])]
            if not any(not re.search(r"verilator|slang", text) for text in near):
                problems.append("%s:%d: waiver without a reason" % (name, line))
                objects.append("%s:%d" % (name, line))
    for name in config_files:
        with open(name, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
        for number, opened in paragraphs(lines, "//"):
            if re.match(r"^\s*(lint_off|coverage_off)\b", lines[number - 1]) and not opened:
                problems.append("%s:%d: waiver without a reason" % (name, number))
                objects.append("%s:%d" % (name, number))
    rules.judge("rule_waiver_reasons", problems, objects)


def paragraphs(lines, comment):
    """Yield each non-blank line number and whether its paragraph opens with a comment."""
    opened = False
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        if not stripped:
            continue
        if number == 1 or not lines[number - 2].strip():
            opened = stripped.startswith(comment)
        yield number, opened


# TIMING EXCEPTIONS
def check_sdc(rules, sdc_files):
    # An exception sits in a paragraph that opens with a comment.
    problems = []
    objects = []
    for name in sdc_files:
        with open(name, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
        for number, opened in paragraphs(lines, "#"):
            words = re.findall(r"[A-Za-z_]+", lines[number - 1].split("#")[0])
            if any(word in SDC_EXCEPTIONS for word in words) and not opened:
                problems.append("%s:%d: timing exception without a reason" % (name, number))
                objects.append("%s:%d" % (name, number))
    if not sdc_files:
        raise ToolError("no SDC file is tracked")
    rules.judge("rule_sdc_exception_reasons", problems, objects)
    extra = sdc_files[1:]
    rules.judge("rule_one_sdc", ["%s: a second constraint file" % path for path in extra], extra)


# ASSERTIONS
def check_checkers(rules, tokens, checker_lists):
    # The RTL bodies hold no assertion, and every checker of a checkers.f list
    # is bound into the RTL and asserts at least one property.
    checkers = set()
    for checker_list in checker_lists:
        with open(checker_list) as handle:
            checkers.update(line.split()[0] for line in handle
                            if line.strip() and not line.lstrip().startswith(("#", "//", "+", "-")))
    problems = []
    objects = []
    for name, stream in tokens.items():
        tags = [token["tag"] for token in stream]
        if name.endswith(".v"):
            for token in stream:
                if token["tag"] in ("assert", "assume", "cover", "restrict", "property", "sequence"):
                    problems.append("%s:%d: %s in an RTL body" % (name, token["line"], token["tag"]))
                    objects.append("%s:%d" % (name, token["line"]))
        elif name in checkers:
            bound = "bind" in tags
            asserted = any(tag == "assert" and following == "property"
                           for tag, following in zip(tags, tags[1:]))
            if not (bound and asserted):
                problems.append("%s: checker without %s" % (name, "a bind" if not bound else "an assert property"))
                objects.append(name)
    missing = sorted(checkers - set(tokens))
    problems += ["%s: listed checker not tracked" % name for name in missing]
    objects += missing
    rules.judge("rule_assertions_in_checkers", problems, objects)


# GENERATED RTL
def check_generated(rules):
    # Make's database must hold no rule that writes a file in rtl/. The flags
    # of the calling make are dropped, so that its job server is not joined.
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    database = run(["make", "--no-print-directory", "-p", "-n", "help"], env=env).stdout.splitlines()
    if not any(line.startswith("# Make data base") for line in database):
        raise ToolError("make printed no data base")
    targets = []
    for index, line in enumerate(database):
        if re.match(r"^rtl/\S*:", line) and (index == 0 or database[index - 1] != "# Not a target:"):
            targets.append(line.split(":")[0])
    rules.judge("rule_hand_written_rtl", ["%s: made by a rule of the Makefile" % target for target in targets],
                targets)


# FORMAL DEPTH
def check_formal_depth(rules, sby_files):
    # A bounded task (bmc or cover) names its depth in its options.
    problems = []
    objects = []
    for name in sby_files:
        with open(name) as handle:
            lines = handle.read().splitlines()
        section = None
        tasks = []
        modes = {}
        depths = set()
        for line in lines:
            stripped = line.split("#")[0].strip()
            if stripped.startswith("["):
                section = stripped.strip("[]")
            elif stripped and section == "tasks":
                tasks.append(stripped.split()[0].rstrip(":"))
            elif stripped and section == "options":
                label, _, setting = stripped.rpartition(":") if ":" in stripped else ("", "", stripped)
                words = setting.split()
                for task in ([label] if label else tasks or [""]):
                    if words[:1] == ["mode"]:
                        modes[task] = words[1]
                    elif words[:1] == ["depth"]:
                        depths.add(task)
        for task, mode in sorted(modes.items()):
            if mode in ("bmc", "cover") and task not in depths:
                problems.append("%s: task %s runs %s without a depth" % (name, task or "(default)", mode))
                objects.append("%s:%s" % (name, task))
    rules.judge("rule_formal_depth", problems, objects)


# FILE LISTS
def check_file_lists(rules, build_dir, checker_lists):
    depfile = os.path.join(build_dir, "rtl_files.txt")
    command = ["slang", "--parse-only", "-f", CORE_LIST, "--Mall", depfile]
    for checker_list in checker_lists:
        command += ["-f", checker_list]
    run(command)
    with open(depfile) as handle:
        listed = {os.path.relpath(os.path.abspath(path)) for path in handle.read().split()}
    sources = tracked("rtl/*.v", "rtl/*.sv", "rtl/*.vh")
    missing = [path for path in sources if path not in listed]
    rules.judge("rule_file_lists", ["%s: in no file list of the engine" % path for path in missing], missing)


# REPOSITORY
def check_repository(rules, files):
    banned = [path for path in files if any(fnmatch.fnmatch(os.path.basename(path), pattern)
                                            for pattern in BANNED_FILES)]
    banned += [path for path in files if path.endswith((".v", ".sv")) and not path.startswith(SOURCE_FOLDERS)]
    rules.judge("rule_repository_file_types", ["%s: file type or place not kept in the project" % path
                                               for path in banned], banned)

    misplaced = sorted({path for path in files if path.startswith("dv/tests/")
                        and path.count("/") > 2 and path.split("/")[2] not in TEST_INPUT_FOLDERS})
    folders = sorted({"/".join(path.split("/")[:3]) for path in misplaced})
    rules.judge("rule_test_input_folders", ["%s: test inputs outside cases/ and fixtures/" % folder
                                            for folder in folders], folders)

    foreign = []
    native = "-march=" + "native"
    # built from pieces, so that this file does not match itself
    shared = re.compile("(/" + "work/|\\.\\./" + "shared|\\bshared" + "/)")
    pointers = []
    for path in files:
        with open(path, "rb") as handle:
            data = handle.read()
        if b"\0" in data:
            continue
        try:
            text = data.decode("utf-8")
        except UnicodeDecodeError:
            foreign.append(("%s: not UTF-8 text" % path, path))
            continue
        for number, line in enumerate(text.splitlines(), 1):
            letters = [char for char in line if ord(char) > 127 and unicodedata.category(char).startswith("L")]
            if letters:
                foreign.append(("%s:%d: non-English letters %s" % (path, number, "".join(letters)),
                                "%s:%d" % (path, number)))
            if native in line:
                pointers.append(("%s:%d: %s" % (path, number, native), "%s:%d" % (path, number)))
            if shared.search(line):
                pointers.append(("%s:%d: path outside the project" % (path, number), "%s:%d" % (path, number)))
    rules.judge("rule_english", [item[0] for item in foreign], [item[1] for item in foreign])
    rules.judge("rule_no_outside_paths", [item[0] for item in pointers], [item[1] for item in pointers])


def main():
    build_dir, waiver_path = sys.argv[1], sys.argv[2]
    os.makedirs(build_dir, exist_ok=True)
    rules = Rules(waiver_path)

    checks = []
    try:
        files = tracked()
        rtl_files = tracked("rtl/*.v")
        rtl_sources = tracked("rtl/*.v", "rtl/*.sv")
        verilog = tracked("*.v", "*.sv")
        checker_lists = tracked("rtl/*/checkers.f")
        config_files = tracked("*.vlt")
        sdc_files = tracked("*.sdc")
    except ToolError as error:
        print("FAIL rule_repository: git could not list the files: %s" % error)
        print("0 passed, 1 failed")
        return 1

    checks.append((["rule_one_module_per_file", "rule_named_connections"],
                   lambda: check_verible(rules, rtl_sources)))
    checks.append((["rule_verilog2005"], lambda: check_verilog2005(rules, rtl_files)))
    checks.append((["rule_module_prefix"], lambda: check_module_prefix(rules, tokens_by_file(verilog, False))))
    checks.append((["rule_one_per_line", "rule_module_size"],
                   lambda: check_layout(rules, tokens_by_file(rtl_files, False))))
    checks.append((["rule_waiver_reasons"],
                   lambda: check_waiver_reasons(rules, tokens_by_file(verilog, True), config_files)))
    checks.append((["rule_sdc_exception_reasons", "rule_one_sdc"], lambda: check_sdc(rules, sdc_files)))
    checks.append((["rule_assertions_in_checkers"],
                   lambda: check_checkers(rules, tokens_by_file(rtl_sources, False), checker_lists)))
    checks.append((["rule_hand_written_rtl"], lambda: check_generated(rules)))
    checks.append((["rule_formal_depth"], lambda: check_formal_depth(rules, tracked("*.sby"))))
    checks.append((["rule_file_lists"], lambda: check_file_lists(rules, build_dir, checker_lists)))
    checks.append((["rule_repository_file_types", "rule_test_input_folders", "rule_english",
                    "rule_no_outside_paths"], lambda: check_repository(rules, files)))

    for names, check in checks:
        try:
            check()
        except (ToolError, ValueError, OSError, KeyError) as error:
            for name in names:
                if name not in rules.judged:
                    rules.broken(name, str(error))

    return rules.finish("rule_waivers_lint")


if __name__ == "__main__":
    sys.exit(main())
