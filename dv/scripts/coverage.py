import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

out, results, build, kinds = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3], sys.argv[4].split()
selected = sys.argv[5:]
root = Path(__file__).resolve().parents[2]
problems = []


# Lines and covergroup bins that a build cannot reach, each with its reason. The twiddle
# table's entries are picked by address, because each case item is a line point of its own.
def twiddle_lines(step):
    path = "rtl/fft/fgr_fft_twiddle.sv"
    text = (root / path).read_text().splitlines()
    picked = set()
    for number, line in enumerate(text, 1):
        match = re.match(r"\s*7'd(\d+): begin", line)
        if match and int(match.group(1)) % step:
            picked.update(range(number, number + 4))
    return path, ",".join(str(number) for number in sorted(picked))


BOTH = ("large", "small")
CONSTANT = "constant function, evaluated only at elaboration"
RETURN = "function branch that ends in return, which Verilator 5.052 never counts"
DEFAULT = "default arm of a case that lists every state code"
CHAINS = "needs two or more chains"
BEAT = "BEAT_CLOCKS is 1 only with two or more chains"

LINE_EXCLUSIONS = [
    (("small",), *twiddle_lines(4),
     "twiddle entries at addresses that are not multiples of 4, which only N = 256 and 512 read"),

    # constant functions
    (BOTH, "rtl/demap/fgr_demap.sv", "48-54,58", CONSTANT),
    (BOTH, "rtl/demap/fgr_demap_pkg.sv", "15-22,37-38,45-50,53,56-61,64,67-70,72", CONSTANT),
    (BOTH, "rtl/eq/fgr_eq_pkg.sv", "105-109,111", CONSTANT),
    (BOTH, "rtl/lib/fgr_cordic.sv", "38-43,45", CONSTANT),
    (BOTH, "rtl/lib/fgr_cordic_iter.sv", "40-45,47", CONSTANT),
    (BOTH, "rtl/lib/fgr_cordic_post.sv", "37-41,43,47-58,60", CONSTANT),
    (BOTH, "rtl/lib/fgr_ram_1p.sv", "22-29", CONSTANT),
    (BOTH, "rtl/lib/fgr_recip.sv", "39-42,44", CONSTANT),

    # returns in function branches
    (BOTH, "rtl/cfo/fgr_cfo.sv", "100-101", RETURN),
    (BOTH, "rtl/ctl/fgr_ctl_tables.sv", "152-155", RETURN),
    (BOTH, "rtl/demap/fgr_demap.sv", "192-196,219-222", RETURN),
    (BOTH, "rtl/demap/fgr_demap_pkg.sv", "28-32", RETURN),
    (BOTH, "rtl/det/fgr_det.sv", "184-185", RETURN),
    (BOTH, "rtl/eq/fgr_eq_apply.sv", "62-65,131-132,140-141", RETURN),
    (BOTH, "rtl/eq/fgr_eq_comb.sv", "131-132,135-138,303-305,307-309,311-313,315-317,637-638", RETURN),
    (BOTH, "rtl/eq/fgr_eq_err.sv", "76-79", RETURN),
    (BOTH, "rtl/eq/fgr_eq_inv.sv", "72-75", RETURN),
    (BOTH, "rtl/eq/fgr_eq_lms.sv", "470-473,483,485,488-489,498-499,510-513", RETURN),
    (BOTH, "rtl/eq/fgr_eq_out.sv", "380-383", RETURN),
    (BOTH, "rtl/eq/fgr_eq_pkg.sv", "43-74,86-89,126-129,140-143", RETURN),
    (BOTH, "rtl/eq/fgr_eq_solve.sv", "238-239,241-248,251-252,254-261,264-265,267-274,277-278,280-287",
     RETURN),
    (BOTH, "rtl/est/fgr_est_div.sv", "65-68,75-78", RETURN),
    (BOTH, "rtl/est/fgr_est_moment.sv", "272-275", RETURN),
    (BOTH, "rtl/est/fgr_est_read.sv", "44-45,69-72,85-88", RETURN),
    (BOTH, "rtl/est/fgr_est_smooth.sv", "251-254", RETURN),
    (BOTH, "rtl/est/fgr_est_weight.sv", "224-227", RETURN),
    (BOTH, "rtl/fe/fgr_fe.sv", "688-689,793-794", RETURN),
    (BOTH, "rtl/lib/fgr_cordic_post.sv", "111-114", RETURN),
    (BOTH, "rtl/pilot/fgr_pilot_track.sv", "65-66", RETURN),

    # default arms
    (BOTH, "rtl/ctl/fgr_ctl_seq.sv", "312", DEFAULT),
    (BOTH, "rtl/det/fgr_det.sv", "876", DEFAULT),
    (BOTH, "rtl/est/fgr_est.sv", "635", DEFAULT),
    (BOTH, "rtl/lib/fgr_div_iter.sv", "208", DEFAULT),
    (BOTH, "rtl/sync/fgr_sync_xcorr.sv", "680", DEFAULT),

    # one chain
    (("small",), "rtl/cfo/fgr_cfo_bins.sv", "204-206", CHAINS),
    (("small",), "rtl/eq/fgr_eq.sv", "96", BEAT),
    (("small",), "rtl/eq/fgr_eq.sv", "288-289", CHAINS),
    (("small",), "rtl/eq/fgr_eq_comb.sv", "107-108,598", CHAINS),
    (("small",), "rtl/eq/fgr_eq_solve.sv", "211-214", BEAT),
    (("small",), "rtl/est/fgr_est.sv", "615-616,631-632", CHAINS),
    (("small",), "rtl/fe/fgr_fe_align.sv", "168-170", CHAINS),
    (("small",), "rtl/fft/fgr_fft.sv", "239-242", CHAINS),
    (("small",), "rtl/sync/fgr_sync.sv", "138-139", CHAINS),
    (("small",), "rtl/sync/fgr_sync_cpc.sv", "203-205", CHAINS),

    # large build
    (("large",), "rtl/ctl/fgr_ctl_tables.sv", "564-565", "FFT_LOG2_MAX is 9, so every bucket holds tones"),
    (("large",), "rtl/eq/fgr_eq_lms.sv", "262-263", "BEAT_CLOCKS is 1, so the read gap stays 0"),
    (("large",), "rtl/pilot/fgr_pilot.sv", "53-54", CONSTANT),
    (("large",), "rtl/pilot/fgr_pilot_fit.sv", "40-41", CONSTANT),
]

BIN_EXCLUSIONS = [
    ("small", r"burst_cg\.fft_size\.n(256|512)", "FFT_LOG2_MAX is 7"),
    ("small", r"burst_cg\.size_x_\w+\.n(256|512)_x_\w+", "FFT_LOG2_MAX is 7"),
    ("small", r"burst_cg\.chain_count\.(two|three|four)", "one chain"),
    ("small", r"burst_cg\.chains_x_modulation\.(two|three|four)_x_\w+", "one chain"),
    ("small", r"burst_cg\.mask\.value\[([1-9]|1[0-4])\]", "one chain, so the only mask is 1"),
]
COVERGROUPS = ["burst_cg", "record_cg", "stream_cg", "corner_cg"]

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
# when any instance reached it. Testbench files are left out. Every line of the data
# file must parse, so that a change of Verilator's format cannot drop points unseen.
lines = defaultdict(dict)
points = defaultdict(dict)
bins = {}
illegal = {}
if merged.exists():
    for number, text in enumerate(merged.read_text().splitlines(), 1):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if match is None:
            if not text.startswith("#"):
                problems.append(f"merged.dat line {number} not parsed: {text[:80]!r}")
            continue
        key, count = match.groups()
        try:
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
            page = fields["page"].split("/")[0]
        except (KeyError, ValueError):
            problems.append(f"merged.dat line {number} not parsed: {text[:80]!r}")
            continue
        hit = int(count) > 0

        # covergroup bins, named group.point.bin
        if page == "v_covergroup":
            name = fields["h"].replace("__vlAnonCG_", "")
            kind = fields.get("bin_type", "")
            if kind == "illegal":
                illegal[name] = illegal.get(name, 0) + int(count)
            elif kind != "ignore":
                bins[name] = bins.get(name, False) or hit
            continue

        path = rtl_path(fields.get("f", ""))
        if path is None:
            continue
        unit = path.parts[1]
        ident = (str(path), fields.get("l"), fields.get("n"), fields.get("o"))
        kind = {"v_line": "line", "v_branch": "branch", "v_toggle": "toggle"}.get(page)
        if kind is None:
            problems.append(f"merged.dat line {number} has an unknown page {page}")
            continue
        points[(unit, kind)][ident] = points[(unit, kind)].get(ident, False) or hit
        if kind in ("line", "branch") and "S" in fields:
            for line in spans(fields["S"]):
                where = (str(path), line)
                lines[unit][where] = lines[unit].get(where, False) or hit

# EXCLUSIONS
# A line or bin that the build cannot reach leaves the figures and is listed with its
# reason. An excluded line or bin that a test reached is an error in this table.
excluded_lines = []
for builds, path, numbers, reason in LINE_EXCLUSIONS:
    if build not in builds:
        continue
    unit = Path(path).parts[1]
    measured = any(where[0] == path for where in lines[unit])
    count = 0
    for line in spans(numbers):
        where = (path, line)
        if where not in lines[unit]:
            continue
        if lines[unit].pop(where):
            problems.append(f"{path}:{line} is excluded but was reached")
        count += 1
    if count == 0 and measured:
        problems.append(f"exclusion {path}:{numbers} matches no line point")
    excluded_lines.append(f"{path}:{numbers if len(numbers) < 60 else '...'} ({count} lines): {reason}")

excluded_bins = []
for first_build, pattern, reason in BIN_EXCLUSIONS:
    if first_build != build:
        continue
    names = [name for name in bins if re.fullmatch(pattern, name)]
    for name in names:
        if bins.pop(name):
            problems.append(f"bin {name} is excluded but was hit")
    if not names and any(name.startswith("top-") for name in selected):
        problems.append(f"bin exclusion {pattern} matches no bin")
    excluded_bins.append(f"{pattern} ({len(names)} bins): {reason}")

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

# UNREACHED LINES
def ranges(numbers):
    runs = []
    for number in sorted(numbers):
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return ",".join(f"{first}" if first == last else f"{first}-{last}" for first, last in runs)


if "line" in kinds:
    report += ["", "unreached lines"]
    for unit in units:
        missed = defaultdict(list)
        for (path, number), hit in lines[unit].items():
            if not hit:
                missed[path].append(number)
        for path in sorted(missed):
            report.append(f"  {path}: {ranges(missed[path])}")
    report += ["", "excluded lines"] + [f"  {entry}" for entry in excluded_lines or ["none"]]

# COVERGROUP BINS
if "user" in kinds:
    report += ["", "covergroup bins"]
    for group in COVERGROUPS:
        names = [name for name in bins if name.split(".")[0] == group]
        if not names and any(name.startswith("top-") for name in selected):
            problems.append(f"covergroup {group} missing from the coverage data")
        hit = sum(bins[name] for name in names)
        report.append(f"  {group:12} {hit:>5} of {len(names):>5} bins hit")
    report += ["", "bins no test hits"]
    report += [f"  {name}" for name in sorted(bins) if not bins[name]] or ["  none"]
    report += ["", "excluded bins"] + [f"  {entry}" for entry in excluded_bins or ["none"]]
    for name, count in sorted(illegal.items()):
        if count:
            problems.append(f"illegal bin {name} hit {count} times")

(out / "coverage.txt").write_text("\n".join(report) + "\n")
print("\n".join(report))

for problem in problems:
    print(f"coverage FAIL: {problem}")
sys.exit(1 if problems else 0)
