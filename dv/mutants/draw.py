#!/usr/bin/env python3
"""Draw the one-line RTL faults of the mutant table, and apply one of them to a copy of the RTL.

  draw.py draw            print the table (dv/mutants/mutants.rst) to standard output
  draw.py apply ID ROOT   apply row ID of the table to the copy of the repository at ROOT
  draw.py run BUILD       run every row in copies under BUILD and report killed or survived
"""

import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

REPO = pathlib.Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.rst"

SEED = b"orw-mutants"
PER_CLASS = 15
EXCLUDED = {"orw_top.sv", "orw_partition.sv"}

# the unit test that owns each file, by file name prefix
OWNERS = [
    ("orw_port_arb", "test-port_arb"),
    ("orw_collect", "test-collect"),
    ("orw_rfc", "test-rfc"),
    ("orw_rf", "test-collect"),
    ("orw_wb", "test-rfc"),
    ("orw_skid", "test-rfc"),
    ("orw_fetch", "test-fetch"),
    ("orw_decode", "test-fetch"),
    ("orw_scoreboard", "test-sched"),
    ("orw_sched", "test-sched"),
    ("orw_simt", "test-simt"),
    ("orw_trap", "test"),
    ("orw_warpctl", "test"),
]

DECLARATION = re.compile(
    r"^\s*(logic|input|output|inout|localparam|parameter|typedef|module|endmodule|import|"
    r"function|endfunction|task|endtask|package|endpackage|genvar|wire|reg|int|bit|"
    r"[a-z_]+_t\s|[a-z_]+_e\s|for\s*\(|end|begin|else\s*begin|default|case|unique|priority|"
    r"always|initial|generate|endgenerate|\.|\)|`)"
)
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
NONBLOCKING = re.compile(r"^\s*[A-Za-z_][\w\[\]\.:+\-\s]*<=")


def owner(name):
    for prefix, test in OWNERS:
        if name.startswith(prefix):
            return test
    raise SystemExit(f"draw.py: no unit test owns {name}")


def rtl_files():
    files = []
    for path in sorted((REPO / "rtl").glob("orw_*.sv")):
        if path.name in EXCLUDED or path.name.endswith("_pkg.sv"):
            continue
        files.append(path)
    return files


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


# fault operators, tried in this order
def invert_condition(code, line):
    match = CONDITION.match(code)
    if not match:
        return None
    open_paren = match.end() - 1
    close_paren = matching_paren(code, open_paren)
    if close_paren < 0:
        return None
    inner = code[open_paren + 1 : close_paren]
    return code[: open_paren + 1] + "!(" + inner + ")" + code[close_paren:]


def swap_equality(code, line):
    for old, new in (("==", "!="), ("!=", "==")):
        index = code.find(old)
        if index >= 0 and code[index - 1 : index] not in ("=", "!", "<", ">"):
            return code[:index] + new + code[index + 2 :]
    return None


def swap_logical(code, line):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def swap_bitwise(code, line):
    for old, new in ((" & ", " | "), (" | ", " & ")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def plus_to_minus(code, line):
    # skip a sum that sizes a cast, such as (Width + 1)'(x)
    for match in re.finditer(r" \+ ", code):
        close_paren = code.find(")", match.end())
        if close_paren >= 0 and "(" not in code[match.end() : close_paren]:
            if code[close_paren + 1 : close_paren + 2] == "'":
                continue
        return code[: match.start()] + " - " + code[match.end() :]
    return None


def drop_inversion(code, line):
    match = re.search(r"[~!](?!=)", code)
    if not match:
        return None
    return code[: match.start()] + code[match.end() :]


def flip_constant(code, line):
    for old, new in (("1'b0", "1'b1"), ("1'b1", "1'b0"), ("'0", "'1"), ("'1", "'0")):
        index = code.find(old)
        if index >= 0 and not (old[0] == "'" and code[index - 1 : index].isalnum()):
            return code[:index] + new + code[index + len(old) :]
    return None


def force_enable(code, line):
    if not line["in_ff"] or line["in_reset"]:
        return None
    match = re.match(r"^(\s*end\s+else\s+if\s*)\(", code)
    if not match:
        return None
    close_paren = matching_paren(code, match.end() - 1)
    if close_paren < 0:
        return None
    return match.group(1) + "(1'b1" + code[close_paren:]


def flip_reset(code, line):
    if not line["in_reset"] or not NONBLOCKING.match(code):
        return None
    return flip_constant(code, line)


def less_to_less_equal(code, line):
    for old, new in ((" < ", " <= "), (" > ", " >= "), (" >= ", " > ")):
        if old in code:
            return code.replace(old, new, 1)
    return None


OPERATORS = [
    ("invert condition", invert_condition),
    ("== to != or back", swap_equality),
    ("swap && and ||", swap_logical),
    ("swap & and |", swap_bitwise),
    ("+ to -", plus_to_minus),
    ("drop an inversion", drop_inversion),
    ("flip a constant bit", flip_constant),
    ("force an enable high", force_enable),
    ("flip a reset value", flip_reset),
    ("< to <=, > to >=", less_to_less_equal),
]


def scan(path):
    """Yield the lines that can take a fault, with their class."""
    in_always = in_ff = in_reset = False
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.rstrip()
        stripped = code.strip()
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))

        if re.match(r"^always_(ff|comb|latch)\b", stripped):
            in_always = True
            in_ff = stripped.startswith("always_ff")
            depth = 0
        line = {"in_ff": in_ff, "in_reset": in_reset}

        if in_always and re.match(r"^(end\s+else\s+)?if\s*\(\s*!rst_n\s*\)", stripped):
            in_reset = True
        elif in_reset and re.match(r"^end\b", stripped):
            in_reset = False
        line["in_reset"] = in_reset and not stripped.startswith("if")

        usable = (
            stripped
            and "//" not in code
            and "`" not in code
            and not stripped.startswith("assert")
            and "rst_n" not in code
            and (CONDITION.match(code) or not DECLARATION.match(code))
        )
        if usable:
            faults = [(name, operator(code, line)) for name, operator in OPERATORS]
            faults = [(name, new) for name, new in faults if new is not None and new != code]
            if faults:
                control = in_always and (CONDITION.match(code) or NONBLOCKING.match(code))
                yield number, code, "control" if control else "other", faults

        if in_always:
            depth += opens - closes
            if depth <= 0 and (closes or stripped.endswith(";")) and not stripped.startswith("always"):
                in_always = in_ff = in_reset = False


def random_stream(directory):
    """A fixed byte stream for shuf, so the draw repeats."""
    path = pathlib.Path(directory) / "random"
    with path.open("wb") as stream:
        for block in range(1 << 15):
            stream.write(hashlib.sha256(SEED + block.to_bytes(4, "little")).digest())
    return path


def draw():
    candidates = {"control": [], "other": []}
    for path in rtl_files():
        relative = path.relative_to(REPO).as_posix()
        for number, code, kind, faults in scan(path):
            candidates[kind].append((relative, number, code, faults))

    rows = []
    with tempfile.TemporaryDirectory() as directory:
        source = random_stream(directory)
        for kind in ("control", "other"):
            keys = "".join(f"{index}\n" for index in range(len(candidates[kind])))
            drawn = subprocess.run(
                ["shuf", "-n", str(PER_CLASS), f"--random-source={source}"],
                input=keys, capture_output=True, text=True, check=True,
            ).stdout.split()
            for index in drawn:
                relative, number, code, faults = candidates[kind][int(index)]
                name, new = faults[number % len(faults)]
                rows.append((relative, number, kind, name, code.strip(), new.strip()))

    rows.sort(key=lambda row: (row[0], row[1]))
    counts = {kind: len(candidates[kind]) for kind in candidates}
    print_table(rows, counts)


def print_table(rows, counts):
    print("Mutants")
    print("=======")
    print()
    print("These are deliberate test bugs. Each row is a one-line fault that ``make mutants`` applies")
    print("to a copy of the RTL, never to the product, and the unit test named in the row is expected")
    print("to fail on it. The lines were drawn once with shuf on a fixed random source by")
    print("``dv/mutants/draw.py draw``, which also generated this table from the RTL as it stood then.")
    print(f"Half of them ({PER_CLASS}) are control logic, meaning conditions, state updates and enables")
    print(f"inside always blocks ({counts['control']} candidate lines), and the other {PER_CLASS} are")
    print(f"taken from the remaining {counts['other']} candidate lines. The fault of each line comes")
    print("from a fixed list of operators. A row leaves the table only if it does not build or its")
    print("line is gone, and a later draw only adds rows.")
    print()
    print("The rows of ``orw_trap`` and ``orw_warpctl`` name ``test``, the whole suite, because these")
    print("units have no unit test of their own.")
    print()
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    print("   * - Id")
    print("     - File")
    print("     - Line")
    print("     - Class")
    print("     - Old text")
    print("     - New text")
    print("     - Test")
    for index, (relative, number, kind, name, old, new) in enumerate(rows, start=1):
        print(f"   * - m{index:02d}")
        print(f"     - {relative}")
        print(f"     - {number}")
        print(f"     - {kind}, {name}")
        print(f"     - ``{old}``")
        print(f"     - ``{new}``")
        print(f"     - {owner(pathlib.Path(relative).name)}")


def table_rows():
    rows = {}
    fields = []
    for text in TABLE.read_text().splitlines():
        match = re.match(r"^   [* ] - (.*)$", text)
        if not match:
            continue
        if text.startswith("   * -"):
            fields = []
        fields.append(match.group(1))
        if len(fields) == 7 and fields[0] != "Id":
            identifier, relative, number, _, old, new, test = fields
            rows[identifier] = {
                "file": relative,
                "line": int(number),
                "old": old[2:-2],
                "new": new[2:-2],
                "test": test,
            }
    return rows


def apply(identifier, root):
    row = table_rows()[identifier]
    path = pathlib.Path(root) / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = row["line"]
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # a line moved by edits above it is the nearest one that still reads the same
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            raise SystemExit(f"{identifier}: line gone, {row['file']} no longer holds the old text")
        number = min(matches, key=lambda match: abs(match - row["line"]))
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


COPIED = ["Makefile", "rtl", "dv", "tools", "formal", "model", "doc", "syn"]
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "1200"))
BUILD_ERROR = re.compile(r"Exiting due to \d+ error|^\S+: error:|error: ld returned", re.MULTILINE)


def copy_repository(target):
    if target.exists():
        shutil.rmtree(target)
    (target / "build").mkdir(parents=True)
    for name in COPIED:
        source = REPO / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, target / name)


def make(root, goal, log):
    """Run one make goal in a copy; return its exit code, or None after the wall-clock limit."""
    command = ["make", "--no-print-directory", "-C", str(root), "BUILD=build", goal]
    with log.open("a") as stream:
        stream.write(f"$ {' '.join(command)}\n")
        stream.flush()
        try:
            return subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT, timeout=TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            return None


def prerequisites(root, goal):
    listing = subprocess.run(
        ["make", "--no-print-directory", "-C", str(root), "BUILD=build", "-pq", goal],
        capture_output=True, text=True,
    ).stdout
    for text in listing.splitlines():
        if text.startswith(goal + ":") and not text.startswith(goal + ":="):
            return [name for name in text.split(":", 1)[1].split() if name.startswith("build/")]
    return []


def goal_defined(root, goal):
    listing = subprocess.run(
        ["make", "--no-print-directory", "-C", str(root), "BUILD=build", "-pq", goal],
        capture_output=True, text=True,
    ).stdout
    return any(text.startswith(goal + ":") and not text.startswith(goal + ":=") for text in listing.splitlines())


def run_row(root, goal, log):
    """Build, then test. Returns build error, time-out, killed or survived."""
    for binary in prerequisites(root, goal):
        code = make(root, binary, log)
        if code is None:
            return "time-out while building (no kill)"
        if code != 0:
            return "build error (no kill)"
    code = make(root, goal, log)
    if code is None:
        return "time-out (no kill)"
    if code == 0:
        return "survived"
    if BUILD_ERROR.search(log.read_text()):
        return "build error (no kill)"
    return "killed"


def run(build):
    build = pathlib.Path(build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = table_rows()
    results = {}

    # each test runs once on the unmodified RTL before its first row; a result recorded in
    # baseline.txt by an earlier run is reused, so delete that file after an RTL change
    base = build / "base"
    copy_repository(base)
    baseline = {}
    recorded = build / "baseline.txt"
    if recorded.exists():
        for text in recorded.read_text().splitlines():
            goal, outcome = text.split(" ", 1)
            baseline[goal] = outcome
    selected = os.environ.get("MUTANT_TESTS", "").split()

    def baseline_of(goal):
        if goal not in baseline:
            log = build / f"base-{goal}.log"
            log.write_text("")
            if not goal_defined(base, goal):
                baseline[goal] = "no such test yet"
            else:
                outcome = run_row(base, goal, log)
                baseline[goal] = "passes" if outcome == "survived" else f"fails on the unmodified RTL ({outcome})"
            with recorded.open("a") as stream:
                stream.write(f"{goal} {baseline[goal]}\n")
            print(f"baseline {goal}: {baseline[goal]}", flush=True)
        return baseline[goal]

    # the whole suite, named by the units without a test of their own, goes last
    for identifier, row in sorted(rows.items(), key=lambda item: (item[1]["test"] == "test", item[0])):
        if selected and row["test"] not in selected:
            results[identifier] = f"not run, {row['test']} is not in MUTANT_TESTS"
        elif baseline_of(row["test"]) != "passes":
            results[identifier] = f"not run, {row['test']} {baseline[row['test']]}"
        else:
            root = build / identifier
            copy_repository(root)
            log = build / f"{identifier}.log"
            log.write_text("")
            try:
                apply(identifier, root)
            except SystemExit as error:
                results[identifier] = str(error)
            else:
                results[identifier] = run_row(root, row["test"], log)
                shutil.rmtree(root / "build", ignore_errors=True)
        print(f"{identifier} {row['file']}:{row['line']} {row['test']}: {results[identifier]}", flush=True)

    report = build / "report.txt"
    report.write_text("".join(f"{identifier} {outcome}\n" for identifier, outcome in results.items()))
    counts = {}
    for outcome in results.values():
        key = outcome.split(",")[0].split(" (")[0]
        counts[key] = counts.get(key, 0) + 1
    print("mutants: " + ", ".join(f"{count} {key}" for key, count in sorted(counts.items())))

    # a survivor or an undecided row fails the run unless the known-issues list names it
    known = (REPO / "doc" / "known_issues.rst").read_text()
    failing = [
        identifier for identifier, outcome in results.items()
        if (outcome.startswith("survived") or "no kill" in outcome or "line gone" in outcome)
        and f"``{identifier}``" not in known
    ]
    if failing:
        print("mutants: not killed and not in the known-issues list: " + " ".join(failing))
        sys.exit(1)


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "draw":
        draw()
    elif len(sys.argv) == 4 and sys.argv[1] == "apply":
        apply(sys.argv[2], sys.argv[3])
    elif len(sys.argv) == 3 and sys.argv[1] == "run":
        run(sys.argv[2])
    else:
        raise SystemExit(__doc__)


if __name__ == "__main__":
    main()
