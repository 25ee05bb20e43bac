#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "mutants")
TABLE = os.path.join(HERE, "mutants.tsv")
RANDOM_SOURCE = os.path.join(HERE, "random_source.bin")
DOC = os.path.join(ROOT, "doc", "mutants.rst")
VARIANT = "slc8"

UNIT_DIRS = ["common", "port", "xbar", "slice", "mem", "part", "csr"]
RAM_MODELS = {"slc_ram_sp.sv", "slc_ram_1r1w.sv"}
COLUMNS = ["id", "unit", "kind", "location", "occurrence", "operator", "old", "new", "test", "result", "measured",
           "note"]
TABLE_HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh applies to a",
    "# copy of rtl/ under build/mutants/<id>/ and runs against the named test. None of them",
    "# is ever applied to rtl/ and none is a switch in the product.",
]

# OPERATORS
# Fixed list in priority order. A drawn line takes the first operator that
# matches its code, at its first match. Arithmetic and bitwise matches inside
# square brackets are passed over so that index and width expressions hold.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![-=>|])>(?![>=])", ">="),
    ("drop-not", r"!(?!=)", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<![+'])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("bitand-to-bitor", r"(?<![&'])&(?![&=])", "|"),
    ("bitor-to-bitand", r"(?<![|'])\|(?![|=-])", "&"),
    ("drop-invert", r"~", ""),
    ("fill-zero-to-one", r"'0", "'1"),
    ("fill-one-to-zero", r"'1", "'0"),
    ("xor-to-or", r"(?<![~])\^(?!~)", "|"),
]

# KIND
# A line is control if it holds a branch condition, or if the signal it
# drives or the function it returns from is named with one of these words.
# Words of four letters or more also count at either end of a name part
# (wready, awvalid). Every other line is datapath.
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "state", "busy", "count", "cnt", "credit", "credits",
    "ptr", "head", "tail", "grant", "gnt", "req", "ack", "full", "empty", "hit", "miss",
    "park", "parked", "wake", "lock", "pend", "pending", "free", "done", "sel", "en",
    "enable", "stall", "hold", "kill", "flush", "start", "last", "first", "fire", "commit",
    "retire", "alloc", "issue", "open", "close", "closed", "active", "idle", "match",
    "err", "error", "we", "re", "push", "pop", "advance", "go", "stop", "irq", "intr", "access",
}

SKIP_STATEMENT = re.compile(
    r"(module|endmodule|input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|"
    r"typedef|import|package|endpackage|function|endfunction|task|endtask|generate|endgenerate|"
    r"genvar|property|endproperty|assert|assume|cover|initial|final|always_ff|always_comb|"
    r"always_latch|always|for|while|repeat|forever|begin|end|endcase)\b"
)
DECLARATION = re.compile(r"^\w+(::\w+)?\s+(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*(,\s*\w+\s*)*;$")
RESET_BRANCH = re.compile(r"^if\s*\(\s*!\s*rst_ni\s*\)\s*(begin)?$")


def is_control(target):
    for token in re.split(r"[^a-z0-9]+", target.lower()):
        if token in CONTROL_WORDS:
            return True
        if any(len(word) >= 4 and (token.startswith(word) or token.endswith(word)) for word in CONTROL_WORDS):
            return True
    return False


def read_filelist(path, relative_to):
    """Source files of a Verilator file list, with -f paths from the run directory and -F paths from the list."""
    files = []
    with open(path) as handle:
        for raw in handle:
            text = raw.split("//")[0].strip()
            if not text or text.startswith("+"):
                continue
            if text.startswith("-F ") or text.startswith("-f "):
                option, name = text.split(None, 1)
                nested = os.path.normpath(os.path.join(relative_to, name))
                base = os.path.dirname(nested) if option == "-F" else relative_to
                files += read_filelist(nested, base)
                continue
            files.append(os.path.relpath(os.path.normpath(os.path.join(relative_to, text)), ROOT))
    return files


def module_graph(files):
    """Module name per file and the modules each module instantiates."""
    names = {}
    bodies = {}
    for path in files:
        full = os.path.join(ROOT, path)
        if not os.path.exists(full):
            continue
        with open(full) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        for match in re.finditer(r"^\s*module\s+(\w+)", text, re.M):
            names[path] = match.group(1)
            bodies[match.group(1)] = text
    children = {}
    for module, text in bodies.items():
        children[module] = {
            other for other in bodies
            if other != module and re.search(r"^\s*" + other + r"\s*(#\s*\(|\w+\s*(\[[^\]]*\]\s*)?\()", text, re.M)
        }
    return names, children


def reachable(top, children):
    seen = set()
    stack = [top]
    while stack:
        module = stack.pop()
        if module in seen:
            continue
        seen.add(module)
        stack += children.get(module, ())
    return seen


def load_tests():
    """Tests of the runner's lists for VARIANT: (name, directory, modules under the testbench top)."""
    tests = []
    for group in sorted(os.listdir(os.path.join(ROOT, "dv"))):
        candidates = [os.path.join("dv", group)]
        if os.path.isdir(os.path.join(ROOT, "dv", group)):
            candidates += [os.path.join("dv", group, sub) for sub in sorted(os.listdir(os.path.join(ROOT, "dv", group)))]
        for directory in candidates:
            listing = os.path.join(ROOT, directory, "tests.txt")
            if not os.path.isfile(listing):
                continue
            with open(listing) as handle:
                for raw in handle:
                    fields = raw.split()
                    if not fields or fields[0].startswith("#"):
                        continue
                    name, variants, top, filelist = fields[:4]
                    if VARIANT not in variants.split(","):
                        continue
                    files = read_filelist(os.path.join(ROOT, directory, filelist), ROOT)
                    names, children = module_graph(files)
                    tests.append((name, directory, reachable(top, children)))
    return tests


def unit_of(path):
    directory = path.split("/")[1]
    if directory != "slice":
        return directory
    return os.path.basename(path)[len("slc_"):-len(".sv")].split("_")[0]


def pick_test(path, module, tests):
    """Unit tests that elaborate the module: its own unit's, else those of the smallest testbench that does."""
    family = os.path.basename(path)[len("slc_"):-len(".sv")].split("_")[0]
    covering = [(name, directory) for name, directory, modules in tests if module in modules]
    size = {}
    for _, directory, modules in tests:
        if module in modules:
            size[directory] = min(size.get(directory, len(modules)), len(modules))
    if not size:
        return "top_*"
    preferred = sorted(d for d in size if os.path.basename(d) in (family, unit_of(path)))
    chosen = (preferred or sorted(size, key=lambda d: (size[d], d)))[0]
    names = [name for name, directory in covering if directory == chosen]
    # Runner filter pattern. Its [[ ]] match takes @(a|b) without extglob set.
    prefix = os.path.commonprefix(names)
    stem = prefix[: prefix.rfind("_") + 1]
    if stem and {name for name, _, _ in tests if name.startswith(stem)} == set(names):
        return stem + "*"
    return names[0] if len(names) == 1 else "@(" + "|".join(names) + ")"


def code_part(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def bracket_depths(code):
    depths = []
    depth = 0
    for char in code:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth = max(depth - 1, 0)
    return depths


def mutate(text):
    """First operator of the list that applies, as (operator, new line), or (None, None)."""
    code, comment = code_part(text)
    depths = bracket_depths(code)
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if depths[match.start()] > 0 and name not in ("eq-to-ne", "ne-to-eq", "and-to-or", "or-to-and"):
                continue
            new = code[: match.start()] + replacement + code[match.end():]
            return name, (new + comment).rstrip()
    return None, None


def candidate_lines(path):
    """Drawable lines of one RTL file: logic statements outside simulation-only code."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    conditional = []
    macro_depth = 0
    target = ""
    function = ""
    for number, raw in enumerate(lines, 1):
        code = code_part(raw)[0].strip()
        header = re.match(r"^function\b[^(]*?(\w+)\s*\(", code)
        if header:
            function = header.group(1)
        elif code.startswith("endfunction"):
            function = ""
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            word, symbol = directive.groups()
            if word in ("ifdef", "ifndef"):
                conditional.append(word == "ifndef" and symbol == "SYNTHESIS")
            elif word in ("else", "elsif") and conditional:
                conditional[-1] = False
            elif word == "endif" and conditional:
                conditional.pop()
            continue
        if macro_depth > 0 or code.startswith("`"):
            macro_depth += code.count("(") - code.count(")")
            macro_depth = max(macro_depth, 0)
            continue
        if any(conditional) or not code:
            continue

        assignment = re.match(r"^(assign\s+)?([\w\.\[\]\s:'+\-*]+?)\s*(<=|=)(?!=)", code)
        port = re.match(r"^\.(\w+)\s*\(", code)
        if assignment:
            target = assignment.group(2)
        elif port:
            target = port.group(1)
        elif re.match(r"^(\w+\s*(,\s*\w+\s*)*:\s*)?return\b", code):
            target = function
        branch = re.search(r"\b(if|case|casez)\s*\(", code)

        skip = (
            "$" in code or '"' in code
            or SKIP_STATEMENT.match(code) and not branch
            or DECLARATION.match(code)
            or RESET_BRANCH.match(code)
            or re.search(r"\bbegin\s*:", code)
        )
        if not skip:
            kind = "control" if branch or is_control(target) else "datapath"
            operator, new = mutate(raw)
            if operator:
                yield number, kind, raw.strip(), operator, new.strip()
        if code.endswith(";") or code.endswith("begin") or code.endswith("end"):
            target = ""


def rtl_files(strict=True):
    shipped = set()
    for variant in ("slc8", "slc2"):
        try:
            shipped.update(read_filelist(os.path.join(ROOT, "rtl", variant + ".f"), ROOT))
        except FileNotFoundError as error:
            if strict:
                sys.exit(f"{variant} file list incomplete: {error.filename}")
    files = []
    for unit in UNIT_DIRS:
        directory = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(directory)):
            path = os.path.join("rtl", unit, name)
            if (name.endswith(".sv") and not name.endswith("_pkg.sv") and name not in RAM_MODELS
                    and not name.endswith("_check.sv") and (path in shipped or not strict)):
                files.append(path)
    return files


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for raw in handle:
                if raw.startswith("#") or not raw.strip():
                    continue
                fields = raw.rstrip("\n").split("\t")
                if fields == COLUMNS:
                    continue
                rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("\n".join(TABLE_HEADER) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def occurrence(location, old):
    """Place of the line among the file's lines of the same text, as k/n, to find it again after it moves."""
    path, number = location.split(":")
    with open(os.path.join(ROOT, path)) as handle:
        same = [index for index, text in enumerate(handle, 1) if text.strip() == old]
    return f"{same.index(int(number)) + 1}/{len(same)}"


def shuf(entries, count):
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + RANDOM_SOURCE],
        input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def drawable(files, rows):
    """Control and datapath pools of drawable locations that no row names yet, with their change."""
    taken = {row["location"] for row in rows}
    used = {row["old"] for row in rows}
    pools = {"control": [], "datapath": []}
    details = {}
    for path in files:
        for number, kind, old, operator, new in candidate_lines(path):
            if "\t" in old:
                sys.exit(f"tab in {path}:{number}")
            location = f"{path}:{number}"
            if location in taken or old in used:
                continue
            pools[kind].append(location)
            details[location] = (old, operator, new)
    return pools, details


def add_rows(rows, files, pools, details, counts):
    """Draw counts[kind] locations from each pool and append them to the table as new rows."""
    tests = load_tests()
    modules, _ = module_graph(files)
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for kind in ("control", "datapath"):
        count = counts[kind]
        if count <= 0:
            continue
        if len(pools[kind]) < count:
            sys.exit(f"only {len(pools[kind])} {kind} lines to draw from")
        for location in shuf(pools[kind], count):
            path = location.split(":")[0]
            old, operator, new = details[location]
            test = pick_test(path, modules[path], tests)
            rows.append({
                "id": f"m{next_id:02d}", "unit": unit_of(path), "kind": kind, "location": location,
                "occurrence": occurrence(location, old),
                "operator": operator, "old": old, "new": new, "test": test,
                "result": "waits" if test.startswith("top_") else "pending", "measured": "", "note": "",
            })
            next_id += 1
    write_table(rows)


def draw(units, control, datapath):
    rows = read_table()
    drawn_units = {row["unit"] for row in rows}
    files = [path for path in rtl_files() if not units or unit_of(path) in units]
    again = sorted({unit_of(path) for path in files} & drawn_units)
    if again:
        sys.exit("already drawn for units: " + " ".join(again))
    if not files:
        sys.exit("no RTL file to draw from")

    pools, details = drawable(files, [])
    add_rows(rows, files, pools, details, {"control": control, "datapath": datapath})
    print(f"{control + datapath} rows drawn from {len(pools['control'])} control and "
          f"{len(pools['datapath'])} datapath lines in {len(files)} files")


def refill(target):
    """Draw rows across every unit until the table holds target rows, half of them control."""
    rows = read_table()
    files = rtl_files()
    counts = {"control": target // 2, "datapath": target - target // 2}
    for row in rows:
        counts[row["kind"]] -= 1
    pools, details = drawable(files, rows)
    add_rows(rows, files, pools, details, counts)
    print(f"table holds {len(rows)} rows")


def render():
    """Rewrite the results table of the mutation document from the mutant table."""
    rows = read_table()
    begin = ".. mutant rows begin"
    end = ".. mutant rows end"
    with open(DOC) as handle:
        text = handle.read()
    if begin not in text or end not in text:
        sys.exit("mutation document has no table markers")

    def literal(value):
        return "``" + value.replace("`", "'") + "``" if value else ""

    body = [begin, "", ".. list-table::", "   :header-rows: 1", "   :widths: 4 6 7 18 9 20 20 10 12 12", ""]
    header = ["Id", "Unit", "Kind", "Line", "Operator", "Old text", "New text", "Test", "Result", "Measured by"]
    body.append("   * - " + header[0])
    body += ["     - " + cell for cell in header[1:]]
    for row in rows:
        result = row["result"] + (f" ({row['note']})" if row["note"] else "")
        cells = [row["id"], row["unit"], row["kind"], literal(row["location"]), row["operator"],
                 literal(row["old"]), literal(row["new"]), literal(row["test"]), result,
                 literal(row["measured"])]
        body.append("   * - " + cells[0])
        body += ["     - " + cell if cell else "     -" for cell in cells[1:]]
    body += ["", end]
    start = text.index(begin)
    stop = text.index(end) + len(end)
    with open(DOC, "w") as handle:
        handle.write(text[:start] + "\n".join(body) + text[stop:])


def record(results, measured):
    rows = read_table()
    by_id = {row["id"]: row for row in rows}
    with open(results) as handle:
        for raw in handle:
            if not raw.strip():
                continue
            identifier, verdict = raw.rstrip("\n").split("\t", 1)
            if identifier not in by_id:
                sys.exit(f"result for unknown row {identifier}")
            by_id[identifier]["result"] = verdict
            by_id[identifier]["measured"] = "" if verdict == "waits" else measured
    write_table(rows)
    render()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="draw only these units, for units whose RTL lands later")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--render", action="store_true", help="only rewrite the document table")
    parser.add_argument("--refill", type=int, metavar="ROWS",
                        help="draw across every unit until the table holds this many rows")
    parser.add_argument("--list", action="store_true", help="print the drawable lines and draw nothing")
    parser.add_argument("--record", metavar="RESULTS", help="write run results into the table and document")
    parser.add_argument("--measured", default="", help="command that measured the recorded results")
    args = parser.parse_args()
    units = set(args.units.replace(",", " ").split())
    if args.record:
        record(args.record, args.measured)
    elif args.render:
        render()
    elif args.refill:
        refill(args.refill)
    elif args.list:
        for path in rtl_files(strict=False):
            if units and unit_of(path) not in units:
                continue
            for number, kind, old, operator, new in candidate_lines(path):
                print(f"{kind}\t{path}:{number}\t{operator}\t{old}\t{new}")
    else:
        draw(units, args.control, args.datapath)


if __name__ == "__main__":
    main()
