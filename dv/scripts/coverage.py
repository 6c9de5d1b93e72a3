import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

out, results, build, kinds = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3], sys.argv[4].split()
selected = sys.argv[5:]
root = Path(__file__).resolve().parents[2]
problems = []

# COVERAGE FILES
# A test that passed must have left its data. A failing test is reported by make test,
# and whatever data it left is merged.
verdicts = {}
if results.exists():
    for line in results.read_text().splitlines():
        verdicts[line.split()[0]] = line.split()[1]
data = []
for name in selected:
    kind, test = name.split("-", 1)
    path = out / kind / test / "coverage.dat"
    if path.exists():
        data.append(str(path))
    elif verdicts.get(name) == "PASS":
        problems.append(f"{name} passed but left no coverage data")
    else:
        print(f"no coverage data from {name} ({verdicts.get(name, 'no result')})")
if not data:
    problems.append("no coverage data at all")

# MERGE
merged = out / "merged.dat"
if data:
    try:
        subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                       check=True, cwd=root, stdout=subprocess.DEVNULL)
    except (OSError, subprocess.CalledProcessError) as error:
        problems.append(f"verilator_coverage failed: {error}")


def rtl_path(name):
    parts = Path(name).parts
    if "rtl" not in parts:
        return None
    index = len(parts) - 1 - parts[::-1].index("rtl")
    return Path(*parts[index:])


def spans(text):
    for item in text.split(","):
        first, _, last = item.partition("-")
        yield from range(int(first), int(last or first) + 1)


# POINTS PER UNIT
# Points of every instance of a module are folded together, so a line counts as reached
# when any instance reached it. Testbench files are left out.
lines = defaultdict(dict)
points = defaultdict(dict)
if merged.exists():
    for text in merged.read_text().splitlines():
        if not text.startswith("C '"):
            continue
        key, _, count = text[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
        path = rtl_path(fields.get("f", ""))
        if path is None:
            continue
        unit = path.parts[1]
        page = fields["page"].split("/")[0]
        hit = int(count) > 0
        ident = (str(path), fields.get("l"), fields.get("n"), fields.get("o"))
        kind = {"v_line": "line", "v_branch": "branch", "v_toggle": "toggle"}.get(page)
        if kind is None:
            continue
        points[(unit, kind)][ident] = points[(unit, kind)].get(ident, False) or hit
        if kind in ("line", "branch") and "S" in fields:
            for number in spans(fields["S"]):
                where = (str(path), number)
                lines[unit][where] = lines[unit].get(where, False) or hit

# REPORT
# A folder whose modules only connect instances (rtl/top) has no line or branch points.
def folder(path):
    return path.parent.name if path.parent.parent.name == "rtl" else path.parent.parent.name


sources = [p for p in (root / "rtl").rglob("*.sv") if "\nmodule " in "\n" + p.read_text()]
units = sorted({folder(p) for p in sources})
procedural = {folder(p) for p in sources if re.search(r"^\s*always", p.read_text(), re.MULTILINE)}
columns = []
if "line" in kinds:
    columns += ["lines", "branches"]
if "toggle" in kinds:
    columns += ["toggles"]


def figure(unit, column):
    if column == "lines":
        marks = lines[unit].values()
    else:
        marks = points[(unit, {"branches": "branch", "toggles": "toggle"}[column])].values()
    marks = list(marks)
    return sum(marks), len(marks)


report = [f"coverage, {build} build, {len(data)} tests merged", ""]
report.append(f"{'unit':8}" + "".join(f"{column:>26}" for column in columns))
totals = {column: [0, 0] for column in columns}
for unit in units:
    cells = []
    for column in columns:
        hit, total = figure(unit, column)
        if total == 0 and column != "toggles" and unit not in procedural:
            cells.append(f"{'no procedural code':>26}")
            continue
        if total == 0 and len(selected) == 1:
            cells.append(f"{'not run':>26}")
            continue
        if total == 0:
            problems.append(f"rtl/{unit}: no {column} in the coverage data")
            cells.append(f"{'missing':>26}")
            continue
        totals[column][0] += hit
        totals[column][1] += total
        flag = " *" if column != "toggles" and hit < 0.9 * total else "  "
        cells.append(f"{hit:>10,} of {total:>7,} {100 * hit / total:5.1f} %{flag}")
    report.append(f"{unit:8}" + "".join(cells))
cells = [f"{hit:>10,} of {total:>7,} {100 * hit / max(total, 1):5.1f} %  " for hit, total in totals.values()]
report.append(f"{'all':8}" + "".join(cells))
report += ["", "* below 90 % of lines or branches"]
(out / "coverage.txt").write_text("\n".join(report) + "\n")
print("\n".join(report))

for problem in problems:
    print(f"coverage FAIL: {problem}")
sys.exit(1 if problems else 0)
