import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

out, results, build, kinds = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3], sys.argv[4].split()
selected = sys.argv[5:]
root = Path(__file__).resolve().parents[2]
problems = []


# Lines and covergroup bins that a build cannot reach, each with its reason. A span of
# lines is named by its first line's number and text and, when it is longer, by its last
# line's number and text. The numbers are hints: a span is looked up by its text, so it
# follows edits of the file, and a span whose text is not found, or is found at several
# places none of which is the hint, fails the run. The twiddle table's entries are
# picked by address, because each case item is a line point of its own.
def twiddle_lines(step):
    path = "rtl/fft/fgr_fft_twiddle.sv"
    text = (root / path).read_text().splitlines()
    picked = []
    for number, line in enumerate(text, 1):
        match = re.match(r"\s*7'd(\d+): begin", line)
        if match and int(match.group(1)) % step:
            picked.append((number, line.strip(), number + 3, text[number + 2].strip()))
    return path, picked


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
    (BOTH, "rtl/demap/fgr_demap.sv", [
        (48, 'function automatic correction_table_t correction_table();', 54, "values[m][k] = 3'(int'(THRESHOLD[m][k]) - (int'(THRESHOLD[m][1]) << (k - 1)));"),
        (58, 'return values;'),
    ], CONSTANT),
    (BOTH, "rtl/demap/fgr_demap_pkg.sv", [
        (15, 'function automatic real norm_of(fgr_mod_e mod);', 22, 'default: return 170.0;'),
        (37, 'function automatic int scaled(fgr_mod_e mod, real value, int frac);', 38, "return int'($floor(value * (2.0 ** real'(frac)) / $sqrt(norm_of(mod)) + 0.5));"),
        (45, 'function automatic threshold_table_t threshold_table();', 50, "values[m][k] = X_W'(unsigned'(scaled(fgr_mod_e'(m), 2.0 ** real'(k), X_F)));"),
        (53, 'return values;'),
        (56, 'function automatic level_table_t level_table();', 61, "values[m][i] = X_W'(unsigned'(scaled(fgr_mod_e'(m), real'(2 * i + 1), X_F)));"),
        (64, 'return values;'),
        (67, 'function automatic amp_table_t amp_table();', 70, "values[m] = AMP_W'(unsigned'(scaled(fgr_mod_e'(m), 1.0, 15)));"),
        (72, 'return values;'),
    ], CONSTANT),
    (BOTH, "rtl/eq/fgr_eq_pkg.sv", [
        (104, 'function automatic phasor_table_t phasor_table();', 108, '+ 0.5)));'),
        (110, 'return table_out;'),
    ], CONSTANT),
    (BOTH, "rtl/lib/fgr_cordic.sv", [
        (38, 'function automatic table_t atan_table();', 43, '(2.0 ** ZW) + 0.5))));'),
        (45, 'return values;'),
    ], CONSTANT),
    (BOTH, "rtl/lib/fgr_cordic_iter.sv", [
        (40, 'function automatic table_t atan_table();', 45, '(2.0 ** ZW) + 0.5))));'),
        (47, 'return values;'),
    ], CONSTANT),
    (BOTH, "rtl/lib/fgr_cordic_post.sv", [
        (37, 'function automatic int inverse_gain();', 41, "gain = gain / $sqrt(1.0 + 2.0 ** real'(-2 * i));"),
        (43, "return int'($floor(gain * (2.0 ** GAIN_F) + 0.5));"),
        (47, 'function automatic logic [GAIN_W:0] gain_digits(int value, bit negative);', 58, 'rest = (rest - digit) / 2;'),
        (60, 'return digits;'),
    ], CONSTANT),
    (BOTH, "rtl/lib/fgr_ram_1p.sv", [
        (22, 'function automatic int macro_depth(int width, int depth);', 29, 'return 4096;'),
    ], CONSTANT),
    (BOTH, "rtl/lib/fgr_recip.sv", [
        (39, 'function automatic seed_table_t seed_table();', 42, "values[i] = SEED_W'(((1 << 21) / (257 + 2 * i) + 1) / 2);"),
        (44, 'return values;'),
    ], CONSTANT),

    # returns in function branches
    (BOTH, "rtl/cfo/fgr_cfo.sv", [
        (106, "if (value > CORDIC_W'(32767)) return 16'sh7fff;", 107, "if (value < -CORDIC_W'(32768)) return 16'sh8000;"),
    ], RETURN),
    (BOTH, "rtl/ctl/fgr_ctl_tables.sv", [
        (152, "if (tone_high == 3'b000) return 2'd0;", 155, "else return 2'd3;"),
    ], RETURN),
    (BOTH, "rtl/demap/fgr_demap.sv", [
        (192, "-3'sd1:  return -weight_wide;", 196, "default: return '0;"),
        (219, "if (rounded > PROD_W'(LLR_MAX)) begin", 222, "return LLR_W'(-LLR_MAX);"),
    ], RETURN),
    (BOTH, "rtl/demap/fgr_demap_pkg.sv", [
        (28, 'MOD_BPSK, MOD_QPSK: return 1;', 32, 'default:            return 4;'),
    ], RETURN),
    (BOTH, "rtl/det/fgr_det.sv", [
        (227, "if (rounded > (SAMPLE_W + 1)'(Q_MAX)) return Q_MAX;", 228, "if (rounded < -(SAMPLE_W + 1)'(Q_MAX)) return -Q_MAX;"),
    ], RETURN),
    (BOTH, "rtl/eq/fgr_eq_apply.sv", [
        (62, 'if (shifted > 32767) begin', 65, "return -16'sd32768;"),
        (131, 'if (d >= 0) begin', 132, "return B_W'(value) <<< d;"),
        (140, 'if (d >= 0) begin', 141, 'return value;'),
    ], RETURN),
    (BOTH, "rtl/eq/fgr_eq_comb.sv", [
        (131, 'if (d <= 0) begin', 132, "return 16'(value) <<< (-d);"),
        (135, 'if (half >= 65535) begin', 138, "return -16'sd32768;"),
        (303, '7, 5:', 305, "'{x2: d22, x1: g.g12_re, x0: g.g12_im, y2: x.re, y1: y.re, y0: y.im, neg: 3'b011}"),
        (307, '6, 4:', 309, "'{x2: d22, x1: g.g12_im, x0: g.g12_re, y2: x.im, y1: y.re, y0: y.im, neg: 3'b110}"),
        (311, '3, 1:', 313, "'{x2: g.g12_re, x1: g.g12_im, x0: d11, y2: x.re, y1: x.im, y0: y.re, neg: 3'b100}"),
        (315, 'default:', 317, "'{x2: g.g12_re, x1: g.g12_im, x0: d11, y2: x.im, y1: x.re, y0: y.im, neg: 3'b001}"),
        (637, "if (d[i] <= 0 && int'(bitlen_r(r[i])) > 15 + int'(d[i])) begin", 638, "return 1'b0;"),
    ], RETURN),
    (BOTH, "rtl/eq/fgr_eq_err.sv", [
        (79, "if (rounded > DIFF_W'(127)) begin", 82, "return -8'sd128;"),
    ], RETURN),
    (BOTH, "rtl/eq/fgr_eq_inv.sv", [
        (72, 'if (value > 32767) begin', 75, "return -16'sd32767;"),
    ], RETURN),
    (BOTH, "rtl/eq/fgr_eq_lms.sv", [
        (577, "if (value > 40'sd131071) begin", 580, "return -18'sd131072;"),
        (590, 'if (t > 0) begin'),
        (592, "return sat_step((wide + (40'sd1 <<< (right - 5'd1))) >>> right);"),
        (595, "if (left >= 6'd20) begin", 596, "return (value == '0) ? '0 : (value < 0) ? -18'sd131072 : 18'sd131071;"),
        (605, "if (leak == '0) begin", 606, "return '0;"),
        (617, "if (value > (STEP_W + 2)'(W_BOUND)) begin", 620, "return COEF_W'(-W_BOUND);"),
    ], RETURN),
    (BOTH, "rtl/eq/fgr_eq_out.sv", [
        (427, 'if (value > 32767) begin', 430, "return -16'sd32768;"),
    ], RETURN),
    (BOTH, "rtl/eq/fgr_eq_pkg.sv", [
        (42, "6'd0: return 9'sd0;", 73, "default: return 9'sd128;"),
        (85, "2'd0: return '{cos: far, sin: near};", 88, "default: return '{cos: near, sin: -far};"),
        (125, "2'd0: return '{cos: far, sin: near};", 128, "default: return '{cos: near, sin: -far};"),
        (139, "if (value > 25'sd32767) begin", 142, "return -16'sd32768;"),
    ], RETURN),
    (BOTH, "rtl/eq/fgr_eq_solve.sv", [
        (238, '0:', 239, 'return'),
        (241, 'x3: a11.re,', 248, 'y0: a21.im'),
        (251, '1:', 252, 'return'),
        (254, 'x3: a12.re,', 261, 'y0: a22.im'),
        (264, '2:', 265, 'return'),
        (267, 'x3: a11.re,', 274, 'y0: a22.im'),
        (277, 'default:', 278, 'return'),
        (280, 'x3: a11.re,', 287, 'y0: a22.re'),
    ], RETURN),
    (BOTH, "rtl/est/fgr_est_div.sv", [
        (67, 'if (value > 32767) begin', 70, "return -16'sd32767;"),
        (77, "if (value < 18'sd1) begin", 80, "return 16'd65535;"),
    ], RETURN),
    (BOTH, "rtl/est/fgr_est_moment.sv", [
        (272, 'if (biased > 32767) begin', 275, "return -16'sd32768;"),
    ], RETURN),
    (BOTH, "rtl/est/fgr_est_read.sv", [
        (44, 'if (!third) begin', 45, "return KPROD_W'(value) <<< 16;"),
        (69, "if (shifted > (ACC_W + 1)'(131071)) begin", 72, "return LS_T_W'(-131072);"),
        (85, 'if (biased > 32767) begin', 88, "return -16'sd32768;"),
    ], RETURN),
    (BOTH, "rtl/est/fgr_est_smooth.sv", [
        (253, 'if (value > 32767) begin', 256, "return -16'sd32767;"),
    ], RETURN),
    (BOTH, "rtl/est/fgr_est_weight.sv", [
        (224, "3'd2: return value << 1;", 227, 'default: return value;'),
    ], RETURN),
    (BOTH, "rtl/fe/fgr_fe.sv", [
        (804, "if (value > (G_W + 1)'((1 << WA_FRAC) - 1)) return wa_t'((1 << WA_FRAC) - 1);", 805, "if (value < -(G_W + 1)'(1 << WA_FRAC)) return -wa_t'(1 << WA_FRAC);"),
        (909, "if (value > (SAMPLE_W + 3)'(32767)) return smp_t'(32767);", 910, "if (value < -(SAMPLE_W + 3)'(32768)) return smp_t'(-32768);"),
    ], RETURN),
    (BOTH, "rtl/lib/fgr_cordic_post.sv", [
        (111, "if (shifted > ROUND_W'((1 <<< (DATA_W - 1)) - 1)) begin", 114, "return $signed({1'b1, {(DATA_W - 1) {1'b0}}});"),
    ], RETURN),
    (BOTH, "rtl/pilot/fgr_pilot_track.sv", [
        (67, 'if (value > limit) return limit;', 68, 'if (value < -limit) return -limit;'),
    ], RETURN),

    # default arms
    (BOTH, "rtl/ctl/fgr_ctl_seq.sv", [
        (362, 'default: front_r <= F_IDLE;'),
    ], DEFAULT),
    (BOTH, "rtl/det/fgr_det.sv", [
        (1430, 'default: state_r <= SEARCH;'),
    ], DEFAULT),
    (BOTH, "rtl/est/fgr_est.sv", [
        (666, 'default: state_r <= ST_IDLE;'),
    ], DEFAULT),
    (BOTH, "rtl/sync/fgr_sync_xcorr.sv", [
        (1009, 'default: begin'),
    ], DEFAULT),

    # one chain
    (("small",), "rtl/cfo/fgr_cfo_bins.sv", [
        (204, "if (int'(bin2_chain_r) == c) begin", 206, 'acc_sel_im = acc_im_r[c];'),
    ], CHAINS),
    (("small",), "rtl/eq/fgr_eq.sv", [
        (102, "assign entry_clocks = (BEAT_CLOCKS == 1 && chain_count < 2) ? (CHAIN_W + 3)'(2) :"),
    ], BEAT),
    (("small",), "rtl/eq/fgr_eq_comb.sv", [
        (107, "if (mask[c] && c > 32'(after)) begin", 108, "found = CHAIN_W'(c);"),
        (598, 'dly_r[i] <= dly_r[i-1];'),
    ], CHAINS),
    (("small",), "rtl/eq/fgr_eq_solve.sv", [
        (211, 'if (BEAT_CLOCKS == 1) begin', 214, 's0       = fifo_in;'),
    ], BEAT),
    (("small",), "rtl/est/fgr_est.sv", [
        (646, 'end else begin', 647, 'chain_r <= next_chain;'),
        (662, 'end else begin', 663, 'chain_r <= next_chain;'),
    ], CHAINS),
    (("small",), "rtl/fe/fgr_fe_align.sv", [
        (168, 'end else begin', 170, "beat_r <= issue_chain + 1'b1;"),
    ], CHAINS),
    (("small",), "rtl/fft/fgr_fft.sv", [
        (268, 'end else if (rd_chain_end) begin', 271, 'rd_rest_r  <= rd_rest_r & ~(ONE_CHAIN << rest_chain);'),
    ], CHAINS),
    (("small",), "rtl/sync/fgr_sync.sv", [
        (138, "if (int'(rd_chain_r) == c) begin", 139, 'o_rd_data <= ring_b_data[c];'),
    ], CHAINS),
    (("small",), "rtl/sync/fgr_sync_cpc.sv", [
        (203, 'if (!found && pair_vld[c]) begin', 205, "found    = 1'b1;"),
    ], CHAINS),

    # large build
    (("large",), "rtl/ctl/fgr_ctl_tables.sv", [
        (564, 'if (u + 6 > FFT_LOG2_MAX) begin', 565, "null_count_r[b][u] <= '0;"),
    ], "FFT_LOG2_MAX is 9, so every bucket holds tones"),
    (("large",), "rtl/eq/fgr_eq_lms.sv", [
        (262, "end else if (gap_r != '0) begin", 263, "gap_r <= gap_r - 2'd1;"),
    ], "BEAT_CLOCKS is 1, so the read gap stays 0"),
    (("large",), "rtl/pilot/fgr_pilot.sv", [
        (53, 'function automatic int limbs(int width);', 54, 'return (width <= 18) ? 1 : 1 + (width - 18 + 16) / 17;'),
    ], CONSTANT),
    (("large",), "rtl/pilot/fgr_pilot_fit.sv", [
        (40, 'function automatic int limbs(int width);', 41, 'return (width <= 18) ? 1 : 1 + (width - 18 + 16) / 17;'),
    ], CONSTANT),
]

# Single arms on lines whose other arm is reached, each named by its line and
# Verilator's name of the arm.
BRANCH_EXCLUSIONS = [
    (BOTH, "rtl/demap/fgr_demap.sv",
     (37, "assign mod_index = (i_dt.mod > MOD_QAM256) ? int'(MOD_QAM256) : int'(i_dt.mod);"),
     "cond_then", "ctl refuses a descriptor with mod above 4, so no such tone reaches demap"),
    (BOTH, "rtl/demap/fgr_demap.sv",
     (234, "assign s2_mod_index = (s2_mod_r > MOD_QAM256) ? int'(MOD_QAM256) : int'(s2_mod_r);"),
     "cond_then", "ctl refuses a descriptor with mod above 4, so no such tone reaches demap"),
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
branch_lines = {}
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
        if kind == "branch":
            branch_lines[ident] = set(spans(fields["S"])) if "S" in fields else set()
        if kind in ("line", "branch") and "S" in fields:
            for line in spans(fields["S"]):
                where = (str(path), line)
                lines[unit][where] = lines[unit].get(where, False) or hit

# EXCLUSIONS
# A line or bin that the build cannot reach leaves the figures and is listed with its
# reason. An excluded line or bin that a test reached is an error in this table.
def resolve(path, span):
    """The line numbers of one span, found by its text, or a problem."""
    first, first_text = span[0], span[1]
    last, last_text = (span[2], span[3]) if len(span) > 2 else (first, first_text)
    if not (root / path).exists():
        return None, f"exclusion {path}:{first}: no such file"
    text = [line.strip() for line in (root / path).read_text().splitlines()]
    length = last - first
    places = [number for number in range(1, len(text) - length + 1)
              if text[number - 1] == first_text and text[number + length - 1] == last_text]
    if first in places:
        return range(first, last + 1), None
    if len(places) == 1:
        return range(places[0], places[0] + length + 1), f"{path}:{first} is now at line {places[0]}"
    if not places:
        return None, f"exclusion {path}:{first}-{last} not found by its first and last line: {first_text!r}"
    return None, f"exclusion {path}:{first} found at lines {places}, none of them the hint"


def ranges(numbers):
    runs = []
    for number in sorted(numbers):
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return ",".join(f"{first}" if first == last else f"{first}-{last}" for first, last in runs)


# A branch arm leaves the branch figures with its lines. An arm without statements of its
# own (the arm that falls through an if) has only the line of its if, and it leaves with
# that line when no test reached it.
def excluded_arm(ident, numbers):
    own = branch_lines.get(ident)
    if own:
        return own <= numbers
    return ident[1] is not None and int(ident[1]) in numbers and not points[(Path(ident[0]).parts[1], "branch")][ident]


excluded_lines = []
moved = []
for builds, path, span_list, reason in LINE_EXCLUSIONS:
    if build not in builds:
        continue
    unit = Path(path).parts[1]
    measured = any(where[0] == path for where in lines[unit])
    numbers = set()
    for span in span_list:
        found, note = resolve(path, span)
        if found is None:
            problems.append(note)
            continue
        if note:
            moved.append(note)
        numbers.update(found)
    count = 0
    for line in sorted(numbers):
        where = (path, line)
        if where not in lines[unit]:
            continue
        if lines[unit].pop(where):
            problems.append(f"{path}:{line} is excluded but was reached")
        count += 1
    branch_count = 0
    for ident in [ident for ident in points[(unit, "branch")] if ident[0] == path]:
        if excluded_arm(ident, numbers):
            if points[(unit, "branch")].pop(ident):
                problems.append(f"{path}:{ident[1]} {ident[3]} arm is excluded but was reached")
            branch_count += 1
    if count == 0 and measured and numbers:
        problems.append(f"exclusion {path}:{ranges(numbers)} matches no line point")
    listed = ranges(numbers)
    excluded_lines.append(f"{path}:{listed if len(listed) < 60 else '...'} ({count} lines, {branch_count} branches): {reason}")

for builds, path, span, arm, reason in BRANCH_EXCLUSIONS:
    if build not in builds:
        continue
    unit = Path(path).parts[1]
    found, note = resolve(path, span)
    if found is None:
        problems.append(note)
        continue
    if note:
        moved.append(note)
    measured = any(ident[0] == path for ident in points[(unit, "branch")])
    arms = [ident for ident in points[(unit, "branch")]
            if ident[0] == path and ident[1] == str(found[0]) and ident[3] == arm]
    for ident in arms:
        if points[(unit, "branch")].pop(ident):
            problems.append(f"{path}:{found[0]} {arm} arm is excluded but was reached")
    if not arms and measured:
        problems.append(f"branch exclusion {path}:{found[0]} {arm} matches no branch point")
    excluded_lines.append(f"{path}:{found[0]} {arm} arm ({len(arms)} branches): {reason}")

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
        flag = "  "
        if column != "toggles" and hit < 0.9 * total:
            flag = " *"
            if len(selected) > 1:
                problems.append(f"rtl/{unit}: {column} {100 * hit / total:.1f} %, below 90 %")
        cells.append(f"{hit:>10,} of {total:>7,} {100 * hit / total:5.1f} %{flag}")
    report.append(f"{unit:8}" + "".join(cells))
cells = [f"{hit:>10,} of {total:>7,} {100 * hit / max(total, 1):5.1f} %  " for hit, total in totals.values()]
report.append(f"{'all':8}" + "".join(cells))
report += ["", "* below 90 % of lines or branches, which fails a run of more than one test"]

# UNREACHED LINES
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
    if moved:
        report += ["", "exclusions found away from their hint"] + [f"  {note}" for note in moved]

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
