#!/usr/bin/env python3
"""usage: coverage_report.py RUNS OUT MINIMUM"""

import pathlib
import re
import subprocess
import sys

runs, out, minimum = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2]), float(sys.argv[3])
rtl = {line.strip() for line in open("rtl/orw.f") if line.strip().startswith("rtl/")}
waivers = []
for number, text in enumerate(open("dv/coverage_waivers.txt"), 1):
    if text.strip() and not text.startswith("#"):
        name, lines, reason = text.split(None, 2)
        first, _, last = lines.partition("-")
        waivers.append([name, int(first), int(last or first), reason.strip(), 0])
problems = []

# RTL lines and branches and the checkers' cover points of each run
out.mkdir(parents=True, exist_ok=True)
filtered = []
for data in sorted(runs.glob("*.dat")):
    kept = ["# SystemC::Coverage-3"]
    for number, text in enumerate(data.read_text(errors="replace").splitlines(), 1):
        match = re.fullmatch(r"C '\x01(.*)' (\d+)", text)
        if not match:
            problems += [] if text.startswith("#") else [f"{data}:{number}: unparsed line"]
            continue
        fields = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01"))
        name, line, kind = fields["f"], int(fields["l"]), fields["t"]
        waiver = next((w for w in waivers if w[0] == name and w[1] <= line <= w[2]), None)
        if waiver:
            waiver[4] += 1
        elif (kind in ("line", "branch") and name in rtl) or (kind == "user" and name.startswith("rtl/chk/")):
            # without the hierarchy a point counts once over every build and instance that holds it
            key = "".join(f"\x01{key}\x02{value}" for key, value in fields.items() if key not in ("h", "page"))
            kept.append(f"C '{key}' {match.group(2)}")
    filtered.append(out / f"filtered_{data.name}")
    filtered[-1].write_text("\n".join(kept) + "\n")
if not filtered:
    sys.exit(f"coverage: no coverage data in {runs}, run make test first")
merged = out / "merged.dat"
for command in (["--write", merged] + filtered, ["--annotate", out / "annotate", "--annotate-min", "1", merged]):
    subprocess.run(["verilator_coverage"] + command, check=True, stdout=subprocess.DEVNULL)
summary = subprocess.run(["verilator_coverage", "--report", "summary", merged], check=True, capture_output=True,
                         text=True).stdout
print(summary, end="")

# figures and misses
figures = dict((kind, (int(hit), int(total))) for kind, hit, total in
               re.findall(r"^\s*(line|branch|user)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)", summary, re.MULTILINE))
for kind in ("line", "branch"):
    hit, total = figures.get(kind, (0, 0))
    if not total or 100.0 * hit / total < minimum:
        problems.append(f"{kind} coverage {hit}/{total} is below {minimum:.0f}%")
merged_text = merged.read_text()
measured = {}
for text in merged_text.splitlines()[1:]:
    point, count = text[4:].rsplit("' ", 1)
    fields = dict(pair.split("\x02", 1) for pair in point.split("\x01"))
    if fields["t"] == "user":
        measured[(fields["f"], int(fields["l"]))] = (fields["o"], int(count))
for path in sorted(pathlib.Path("rtl/chk").glob("*.sv")):
    text = re.sub(r"//[^\n]*", "", path.read_text())
    for match in re.finditer(r"\bcover\s+property\b", text):
        where = (path.as_posix(), text.count("\n", 0, match.start()) + 1)
        name, count = measured.get(where, ("", None))
        if not count:
            problems.append(f"cover point {where[0]}:{where[1]} {name} " + ("not built" if count is None else "missed"))

# files with no data, and waivers
measured_files = {name for name in rtl if f"\x01f\x02{name}\x01" in merged_text}
for name in sorted(rtl - measured_files):
    if re.search(r"^\s*always", pathlib.Path(name).read_text(), re.MULTILINE) and not any(w[0] == name for w in waivers):
        problems.append(f"{name} has no coverage data")
for name, first, last, reason, used in waivers:
    print(f"waived {name}:{first}-{last}: {reason}")
    if not used and name in measured_files:
        problems.append(f"waiver {name}:{first}-{last} matches no point")
print("annotated sources:", out / "annotate")
print("coverage: " + ("FAIL\n  " + "\n  ".join(problems) if problems else "PASS"))
sys.exit(1 if problems else 0)
