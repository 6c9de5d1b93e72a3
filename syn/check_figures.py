#!/usr/bin/env python3
import re
import sys

NUMBER = r"([-+]?(?:\d+\.?\d*(?:e[-+]?\d+)?|inf))"

# Each figure is found by the words before it, and a line with those words that
# does not parse fails like a missing one.
SYNTH = {
    "SLACK_ALL": rf"SLACK_ALL {NUMBER}",
    "SLACK_DATA": rf"SLACK_DATA {NUMBER}",
    "SLACK_REG": rf"SLACK_REG {NUMBER}",
}


def place_figures(corner):
    return {
        f"{corner} corner worst register-to-register": rf"{corner} corner worst register-to-register setup slack {NUMBER} ns against {NUMBER} ns",
        f"{corner} corner worst setup slack, all paths": rf"{corner} corner worst setup slack, all paths {NUMBER} ns, TNS {NUMBER} ns",
    }


def pnr_figures(corners):
    figures = {
        "routed nets": rf"routed nets (\d+) of (\d+)",
        "router DRC violations": rf"router DRC violations (\d+)",
    }
    for corner in corners:
        figures[f"{corner} corner worst setup slack"] = (
            rf"{corner} corner worst setup slack {NUMBER} ns, worst hold slack {NUMBER} ns")
    return figures


def read(path, figures):
    found, problems = {}, []
    try:
        text = open(path).read().splitlines()
    except OSError as error:
        return found, [f"cannot read {path}: {error.strerror}"]
    for line in text:
        for key, pattern in figures.items():
            if not line.startswith(key):
                continue
            match = re.fullmatch(pattern, line.strip(), re.IGNORECASE)
            if match is None:
                problems.append(f"line not parsed: {line.strip()}")
            elif key in found:
                problems.append(f"figure given twice: {key}")
            else:
                found[key] = [float(value) for value in match.groups()]
    problems += [f"figure missing: {key}" for key in figures if key not in found]
    return found, problems


def check(mode, path, corners):
    if mode == "synth":
        found, problems = read(path, SYNTH)
        for key in ("SLACK_DATA", "SLACK_REG"):
            if key in found and found[key][0] < 0:
                problems.append(f"negative setup slack {found[key][0]:.3f} ns ({key})")
    elif mode == "place":
        found, problems = read(path, place_figures(corners[0]))
        for key, values in found.items():
            if values[0] < 0:
                problems.append(f"negative setup slack {values[0]:.3f} ns ({key})")
    elif mode == "pnr":
        found, problems = read(path, pnr_figures(corners))
        routed = found.get("routed nets")
        if routed and (routed[1] == 0 or routed[0] != routed[1]):
            problems.append(f"{int(routed[1] - routed[0])} of {int(routed[1])} nets not routed")
        drc = found.get("router DRC violations")
        if drc and drc[0] != 0:
            problems.append(f"{int(drc[0])} router DRC violations")
        for corner in corners:
            slack = found.get(f"{corner} corner worst setup slack")
            if slack and slack[0] < 0:
                problems.append(f"negative setup slack {slack[0]:.3f} ns at the {corner} corner")
            if slack and slack[1] < 0:
                problems.append(f"negative hold slack {slack[1]:.3f} ns at the {corner} corner")
    else:
        problems = [f"unknown mode {mode}"]
    return problems


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: check_figures.py synth|place|pnr REPORT [CORNER ...]")
    mode, path, corners = sys.argv[1], sys.argv[2], sys.argv[3:]
    if mode in ("place", "pnr") and not corners:
        sys.exit(f"{mode}: no corner given")
    problems = check(mode, path, corners)
    for problem in problems:
        print(f"FAIL {problem}")
    if not problems:
        print("PASS every figure found, no negative slack" + (", every net routed, no DRC violation" if mode == "pnr" else ""))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
