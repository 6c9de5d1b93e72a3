import sys
from pathlib import Path

results, build, selected = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
known = {}
for line in Path(__file__).resolve().parents[1].joinpath("tests", "known_failures.txt").read_text().splitlines():
    fields = line.split(None, 2)
    if len(fields) == 3 and not line.startswith("#") and fields[0] == build:
        known[fields[1]] = fields[2]

lines = results.read_text().splitlines() if results.exists() else []
seen = {line.split()[0] for line in lines}
lines += [f"{name} FAIL no result" for name in selected if name not in seen]
if not lines:
    print("no test ran")
    sys.exit(1)

passed = failed = expected = 0
for line in lines:
    name, verdict = line.split()[0], line.split()[1]
    test = name.split("-", 1)[1]
    if verdict == "PASS":
        passed += 1
    elif test in known:
        expected += 1
        print(f"known failure: {name} ({known[test]})")
    else:
        failed += 1
if expected:
    print(f"{expected} known failures listed in dv/tests/known_failures.txt")
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
