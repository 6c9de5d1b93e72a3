import re
import sys
from pathlib import Path

results, build, selected = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
problems = []

# KNOWN FAILURES
# An entry line gives the build, the test and the reason. The indented lines under it are
# the RESULT FAIL lines that the test prints today, and a waiver holds only for exactly
# those lines.
known = {}
entry = None
listing = Path(__file__).resolve().parents[1] / "tests" / "known_failures.txt"
for number, line in enumerate(listing.read_text().splitlines(), 1):
    if not line.strip() or line.startswith("#"):
        continue
    if line.startswith("  "):
        if entry is None:
            problems.append(f"known_failures.txt line {number}: failure line without an entry")
        else:
            entry["lines"].append(line.strip())
        continue
    fields = line.split(None, 2)
    if len(fields) < 3 or fields[0] not in ("large", "small"):
        problems.append(f"known_failures.txt line {number} not parsed: {line[:60]!r}")
        entry = None
        continue
    entry = {"reason": fields[2], "lines": []}
    if fields[0] == build:
        known[fields[1]] = entry
for test, waiver in known.items():
    if not waiver["lines"]:
        problems.append(f"known_failures.txt: {build} {test} names no failure line")


def failure_lines(name):
    kind, test = name.split("-", 1)
    log = results.parent / kind / test / "sim.log"
    if not log.exists():
        return None, "no sim.log"
    text = log.read_text(errors="replace").splitlines()
    errors = [line for line in text if line.startswith("%Error") or "Assertion failed" in line]
    if errors:
        return None, f"simulator error: {errors[0][:100]}"
    return sorted(line.strip() for line in text if line.startswith("RESULT FAIL")), None


def waived(name, verdict):
    """The reason a FAIL is the listed one, or None with what differs."""
    test = name.split("-", 1)[1]
    waiver = known.get(test)
    if waiver is None:
        return None, "not listed"
    if not re.fullmatch(r"FAIL \(rc=0\)", verdict):
        return None, f"listed, but failed as '{verdict}'"
    got, error = failure_lines(name)
    if error:
        return None, f"listed, but {error}"
    expected = sorted(waiver["lines"])
    if got == expected:
        return waiver["reason"], None
    new = [line for line in got if line not in expected]
    gone = [line for line in expected if line not in got]
    detail = "; ".join([f"new: {line}" for line in new[:3]] + [f"not printed: {line}" for line in gone[:3]])
    return None, f"listed, but its failure lines differ ({detail})"


verdicts = {}
if results.exists():
    for line in results.read_text().splitlines():
        fields = line.split(None, 1)
        if len(fields) < 2:
            problems.append(f"result line not parsed: {line!r}")
            continue
        verdicts[fields[0]] = fields[1]
for name in selected:
    verdicts.setdefault(name, "FAIL no result")
if not verdicts:
    print("no test ran")
    sys.exit(1)

passed = failed = expected = 0
for name, verdict in sorted(verdicts.items()):
    test = name.split("-", 1)[1]
    if verdict == "PASS" and test in known:
        failed += 1
        print(f"listed test passed: {name} passes but is in dv/tests/known_failures.txt, remove its entry")
    elif verdict == "PASS":
        passed += 1
    else:
        reason, why = waived(name, verdict)
        if reason:
            expected += 1
            print(f"known failure: {name} ({reason})")
        else:
            failed += 1
            print(f"failed: {name} {verdict}, {why}")
for problem in problems:
    print(f"summary FAIL: {problem}")
if expected:
    print(f"{expected} known failures, each as listed in dv/tests/known_failures.txt")
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed or problems else 0)
