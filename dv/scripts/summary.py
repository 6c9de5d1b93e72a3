import sys
from pathlib import Path

path = Path(sys.argv[1])
lines = path.read_text().splitlines() if path.exists() else []
passed = sum(1 for line in lines if line.endswith(" PASS"))
failed = len(lines) - passed
if not lines:
    print("no test ran")
    sys.exit(1)
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
