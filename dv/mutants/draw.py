#!/usr/bin/env python3
"""Mutant table of dv/mutants/mutants.rst.

  draw.py draw COUNT [PREFIX...]   append drawn rows until COUNT rows apply, half of them control logic,
                                   on the files whose names start with a PREFIX (every file without one)
  draw.py run BUILD JOBS [ID...]   run every row, or the rows named, against its tests in copies under BUILD
"""

import concurrent.futures
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile

REPO = pathlib.Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.rst"
KNOWN_ISSUES = REPO / "doc" / "known_issues.rst"
SEED = b"orw-mutants"
EXCLUDED = {"orw_top.sv", "orw_partition.sv"}
MOST_WAIVED = 2
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "900"))
MAKE_ARGS = shlex.split(os.environ.get("MUTANT_MAKE_ARGS", ""))
FALLBACK_ARGS = shlex.split(os.environ.get("MUTANT_FALLBACK_ARGS", ""))

# the tests that exercise each unit, by file name prefix; trap and warp control add their top-level tests
TRAP_TESTS = "test-trap dv-top-regs dv-top-trap_timing dv-top-trap_illegal dv-top-trap_barrier dv-top-containment"
WARPCTL_TESTS = "test-warpctl dv-top-barrier dv-top-launch_error dv-top-trap_barrier dv-top-trap_timing dv-top-first-launch dv-top-mix"
OWNERS = [("orw_port_arb", "test-port_arb"), ("orw_collect", "test-collect"), ("orw_rfc", "test-rfc"),
          ("orw_rf", "test-collect"), ("orw_wb", "test-rfc"), ("orw_skid", "test-rfc"), ("orw_fetch", "test-fetch"),
          ("orw_decode", "test-fetch"), ("orw_scoreboard", "test-sched"), ("orw_sched", "test-sched"),
          ("orw_simt", "test-simt"), ("orw_pick", "test-sched"), ("orw_trap", TRAP_TESTS), ("orw_warpctl", WARPCTL_TESTS)]

DECLARATION = re.compile(
    r"^\s*(logic|input|output|inout|localparam|parameter|typedef|module|endmodule|import|"
    r"function|endfunction|task|endtask|package|endpackage|genvar|wire|reg|int|bit|"
    r"[a-z_]+_t\s|[a-z_]+_e\s|for\s*\(|end|begin|else\s*begin|default|case|unique|priority|"
    r"always|initial|generate|endgenerate|\.|\)|`)"
)
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
NONBLOCKING = re.compile(r"^\s*[A-Za-z_][\w\[\]\.:+\-\s]*<=")


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0 and text[index] == ")":
            return index
    return -1


# fault operators, tried in this order
def invert_condition(code, line):
    match = CONDITION.match(code)
    end = closing(code, match.end() - 1) if match else -1
    return code[: match.end()] + "!(" + code[match.end() : end] + ")" + code[end:] if end >= 0 else None


def swap_equality(code, line):
    for old, new in (("==", "!="), ("!=", "==")):
        index = code.find(old)
        if index >= 0 and code[index - 1 : index] not in ("=", "!", "<", ">"):
            return code[:index] + new + code[index + 2 :]
    return None


def swap_pair(pairs):
    return lambda code, line: next((code.replace(old, new, 1) for old, new in pairs if old in code), None)


def plus_to_minus(code, line):
    # a sum that sizes a cast, such as (Width + 1)'(x), is left alone
    for match in re.finditer(r" \+ ", code):
        end = code.find(")", match.end())
        if not (end >= 0 and "(" not in code[match.end() : end] and code[end + 1 : end + 2] == "'"):
            return code[: match.start()] + " - " + code[match.end() :]
    return None


def drop_inversion(code, line):
    match = re.search(r"[~!](?!=)", code)
    return code[: match.start()] + code[match.end() :] if match else None


def flip_constant(code, line):
    for old, new in (("1'b0", "1'b1"), ("1'b1", "1'b0"), ("'0", "'1"), ("'1", "'0")):
        index = code.find(old)
        if index >= 0 and not (old[0] == "'" and code[index - 1 : index].isalnum()):
            return code[:index] + new + code[index + len(old) :]
    return None


def force_enable(code, line):
    match = re.match(r"^(\s*end\s+else\s+if\s*)\(", code)
    if not line["in_ff"] or line["in_reset"] or not match:
        return None
    end = closing(code, match.end() - 1)
    return match.group(1) + "(1'b1" + code[end:] if end >= 0 else None


def flip_reset(code, line):
    return flip_constant(code, line) if line["in_reset"] and NONBLOCKING.match(code) else None


OPERATORS = [
    ("invert condition", invert_condition),
    ("== to != or back", swap_equality),
    ("swap && and ||", swap_pair((("&&", "||"), ("||", "&&")))),
    ("swap & and |", swap_pair(((" & ", " | "), (" | ", " & ")))),
    ("+ to -", plus_to_minus),
    ("drop an inversion", drop_inversion),
    ("flip a constant bit", flip_constant),
    ("force an enable high", force_enable),
    ("flip a reset value", flip_reset),
    ("< to <=, > to >=", swap_pair(((" < ", " <= "), (" > ", " >= "), (" >= ", " > ")))),
]


def scan(path):
    """Lines that can take a fault, with their class and faults."""
    in_always = in_ff = in_reset = False
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.rstrip()
        stripped = code.strip()
        if re.match(r"^always_(ff|comb|latch)\b", stripped):
            in_always, in_ff, depth = True, stripped.startswith("always_ff"), 0
        if in_always and re.match(r"^(end\s+else\s+)?if\s*\(\s*!rst_n\s*\)", stripped):
            in_reset = True
        elif in_reset and re.match(r"^end\b", stripped):
            in_reset = False
        line = {"in_ff": in_ff, "in_reset": in_reset and not stripped.startswith("if")}

        usable = stripped and not any(mark in code for mark in ("//", "`", "rst_n"))
        if usable and not stripped.startswith("assert") and (CONDITION.match(code) or not DECLARATION.match(code)):
            faults = [(name, operator(code, line)) for name, operator in OPERATORS]
            faults = [(name, new) for name, new in faults if new is not None and new != code]
            if faults:
                control = in_always and (CONDITION.match(code) or NONBLOCKING.match(code))
                yield number, stripped, "control" if control else "other", faults

        if in_always:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if depth <= 0 and (re.search(r"\bend\b", code) or stripped.endswith(";")) and not stripped.startswith("always"):
                in_always = in_ff = in_reset = False


def table_rows():
    rows, fields = {}, []
    for text in TABLE.read_text().splitlines():
        match = re.match(r"^   [* ] - (.*)$", text)
        if not match:
            continue
        fields = [] if text.startswith("   * -") else fields
        fields.append(match.group(1))
        if len(fields) == 7 and fields[0] != "Id":
            file, line, kind, old, new, tests = fields[1:]
            rows[fields[0]] = {"file": file, "line": int(line), "kind": kind, "old": old[2:-2], "new": new[2:-2],
                               "tests": tests.split()}
    return rows


def find_line(lines, row):
    """The line of the row's old text nearest its recorded number, or None when it is gone."""
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    return min(matches, key=lambda index: abs(index + 1 - row["line"])) if matches else None


def draw(count, prefixes=()):
    rows = table_rows()
    taken = {(row["file"], row["old"]) for row in rows.values()}
    applying = [row for row in rows.values() if find_line((REPO / row["file"]).read_text().splitlines(), row) is not None]
    candidates = {"control": [], "other": []}
    for path in sorted((REPO / "rtl").glob("orw_*.sv")):
        if path.name in EXCLUDED or path.name.endswith("_pkg.sv"):
            continue
        if prefixes and not path.name.startswith(tuple(prefixes)):
            continue
        relative = path.relative_to(REPO).as_posix()
        for number, code, kind, faults in scan(path):
            if (relative, code) not in taken:
                candidates[kind].append((relative, number, code, kind, faults))

    added = []
    with tempfile.TemporaryDirectory() as directory:
        source = pathlib.Path(directory) / "random"
        source.write_bytes(b"".join(hashlib.sha256(SEED + block.to_bytes(4, "little")).digest() for block in range(1 << 15)))
        for kind in ("control", "other"):
            needed = count // 2 - sum(row["kind"].startswith(kind) for row in applying)
            order = subprocess.run(["shuf", f"--random-source={source}"], capture_output=True, text=True, check=True,
                                   input="".join(f"{index}\n" for index in range(len(candidates[kind])))).stdout.split()
            added += [candidates[kind][int(index)] for index in order[: max(needed, 0)]]

    number = max((int(identifier[1:]) for identifier in rows), default=0)
    with TABLE.open("a") as table:
        for relative, line, code, kind, faults in sorted(added):
            name, new = faults[line % len(faults)]
            tests = next(test for prefix, test in OWNERS if pathlib.Path(relative).name.startswith(prefix))
            number += 1
            table.write(f"   * - m{number:02d}\n     - {relative}\n     - {line}\n     - {kind}, {name}\n"
                        f"     - ``{code}``\n     - ``{new.strip()}``\n     - {tests}\n")
    print(f"draw: {len(added)} rows added")


def execute(command, log, cwd=None):
    """Exit code of a command, or None after the wall-clock limit."""
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with log.open("a") as stream:
        stream.write("$ " + shlex.join(command) + "\n")
        stream.flush()
        process = subprocess.Popen(command, stdout=stream, stderr=subprocess.STDOUT, cwd=cwd, env=environment,
                                   start_new_session=True)
        try:
            return process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def make(root, goals, arguments):
    return ["make", "--no-print-directory", "-C", str(root), "BUILD=build"] + arguments + goals


def simulators(root, test, arguments):
    listing = subprocess.run(make(root, ["-pq", test], arguments), capture_output=True, text=True).stdout
    rule = re.search(rf"^{re.escape(test)}:(?!=)(.*)$", listing, re.MULTILINE)
    return [name for name in rule.group(1).split() if name.startswith("build/")] if rule else None


def equivalent(build, name, root, log):
    """A survivor with proofs of its own (ID.eqy, ID-*.eqy, ID.sby) is checked against the original."""
    proofs = sorted(TABLE.parent.glob(f"{name}.eqy")) + sorted(TABLE.parent.glob(f"{name}-*.eqy"))
    proofs += sorted(TABLE.parent.glob(f"{name}.sby"))
    if not proofs:
        return "survived"
    work = build / f"{name}-proof"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir()
    (work / "gold").symlink_to(REPO)
    (work / "gate").symlink_to(root)
    for proof in proofs:
        # every task of an sby proof runs, one after another
        place = ["--sequential", "--prefix"] if proof.suffix == ".sby" else ["-d"]
        code = execute([proof.suffix[1:], "-f"] + place + [proof.stem, str(proof)], log, cwd=work)
        if code != 0:
            return f"survived, {proof.name} {'timed out' if code is None else 'failed'}"
    return "survived, proved equivalent by " + " and ".join(sorted({proof.suffix[1:] for proof in proofs}))


def copy(build, name):
    root, log = build / name, build / f"{name}.log"
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree(REPO, root, ignore=lambda folder, entries: {"build", ".git"} & set(entries))
    log.write_text("")
    return root, log


def trial(build, name, row, arguments):
    """Copy the repository, apply the row, build and run its tests."""
    root, log = copy(build, name)
    try:
        path = root / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        index = find_line(lines, row)
        if index is None:
            return "line gone"
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        path.write_text("".join(lines))
        for test in row["tests"]:
            binaries = simulators(root, test, arguments[test])
            if binaries is None:
                return f"no test {test}"
            code = execute(make(root, binaries, arguments[test]), log) if binaries else 0
            if code is None or code:
                return f"{'time-out building' if code is None else 'build error in'} {test}, no kill"
            code = execute(make(root, [test], arguments[test]), log)
            if code is None or code:
                return f"time-out in {test}, no kill" if code is None else f"killed by {test}"
        return equivalent(build, name, root, log)
    finally:
        shutil.rmtree(root, ignore_errors=True)


def baseline(build, name, tests, arguments):
    """Outcome of each test on an unmodified copy, in which each simulator is built once."""
    root, log = copy(build, name)
    outcomes = {}
    try:
        for test in tests:
            binaries = simulators(root, test, arguments)
            if binaries is None:
                outcomes[test] = f"no test {test}"
                continue
            code = execute(make(root, binaries, arguments), log) if binaries else 0
            if code is None or code:
                outcomes[test] = f"{'time-out building' if code is None else 'build error in'} {test}"
                continue
            code = execute(make(root, [test], arguments), log)
            outcomes[test] = "passes" if code == 0 else f"{'time-out in' if code is None else 'fails'} {test}"
        return outcomes
    finally:
        shutil.rmtree(root, ignore_errors=True)


def groups(tests):
    """Tests that share a prerequisite in the build folder, so that one copy builds it once."""
    needs = {test: set(simulators(REPO, test, MAKE_ARGS) or ()) for test in tests}
    joined = []
    for test in tests:
        linked = [group for group in joined if any(needs[test] & needs[other] for other in group)]
        joined = [group for group in joined if group not in linked] + [sum(linked, []) + [test]]
    return joined


def run(build, jobs, selected):
    build = pathlib.Path(build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = {identifier: row for identifier, row in table_rows().items() if identifier in selected or not selected}
    waived = set(re.findall(r"^ *\* - ``(m\d+)`` *$", KNOWN_ISSUES.read_text(), re.MULTILINE)) & set(rows)
    tests = sorted({test for row in rows.values() for test in row["tests"]})
    arguments = {test: MAKE_ARGS for test in tests}

    # a test that fails unmodified under the first simulator gets the fallback build
    def check(index_group):
        index, group = index_group
        outcomes = baseline(build, f"base-first-{index}", group, MAKE_ARGS)
        failed = [test for test in group if outcomes[test] != "passes"]
        if failed and FALLBACK_ARGS:
            for test in failed:
                print(f"baseline {test}: {outcomes[test]} with {shlex.join(MAKE_ARGS)}, trying {shlex.join(FALLBACK_ARGS)}",
                      flush=True)
                arguments[test] = FALLBACK_ARGS
            outcomes.update(baseline(build, f"base-fallback-{index}", failed, FALLBACK_ARGS))
        for test in group:
            print(f"baseline {test}: {outcomes[test]}", flush=True)
        return outcomes

    def mutant(identifier):
        outcome = trial(build, identifier, rows[identifier], arguments)
        print(f"{identifier}: {outcome}", flush=True)
        return outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        passing = {}
        for outcomes in pool.map(check, enumerate(groups(tests))):
            passing.update(outcomes)
        runnable = [identifier for identifier, row in rows.items() if all(passing[test] == "passes" for test in row["tests"])]
        results = dict(zip(runnable, pool.map(mutant, runnable)))

    failing, report = [], []
    for identifier, row in rows.items():
        outcome = results.get(identifier, "not run, a test fails unmodified")
        results[identifier] = outcome
        if not outcome.startswith("killed") and "proved equivalent" not in outcome:
            outcome += ", waived" if identifier in waived else ""
            failing += [] if identifier in waived else [identifier]
        report.append(f"{identifier} {row['file']}:{row['line']} {' '.join(row['tests'])}: {outcome}")
    killed = sum(outcome.startswith("killed") for outcome in results.values())
    proved = sum("proved equivalent" in outcome for outcome in results.values())
    report.append(f"mutants: {killed} of {len(rows)} killed, {proved} proved equivalent, {len(waived)} waived")
    if failing:
        report.append("mutants: FAIL, not killed and not waived: " + " ".join(failing))
    if len(waived) > MOST_WAIVED:
        report.append(f"mutants: FAIL, {len(waived)} rows waived, at most {MOST_WAIVED} may be")
    (build / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if failing or len(waived) > MOST_WAIVED or not rows else 0


if __name__ == "__main__":
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]), sys.argv[3:])
    elif len(sys.argv) >= 4 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2], int(sys.argv[3]), sys.argv[4:]))
    else:
        sys.exit(__doc__)
