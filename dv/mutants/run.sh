#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [-n] ID...   (-n applies the mutant and prints its diff only)
set -uo pipefail
cd "$(dirname "$0")/../.."

dir=dv/mutants
table=$dir/table.tsv
dry=0
if [ "${1:-}" = "-n" ]; then
  dry=1
  shift
fi
[ $# -gt 0 ] || { echo "usage: $0 [-n] ID..."; exit 2; }

status=0
for id in "$@"; do
  row=$(grep -v '^#' "$table" | awk -F'\t' -v id="$id" '$1 == id')
  if [ -z "$row" ]; then
    echo "mutant $id: not in the table"
    status=1
    continue
  fi
  test=$(printf '%s\n' "$row" | cut -f7)
  scratch=$PWD/build/mutants/$id

  # COPY AND APPLY
  # The Makefile includes syn/flow.mk, so syn/ is copied with rtl/ and dv/.
  rm -rf "$scratch"
  mkdir -p "$scratch"
  cp -r rtl dv syn Makefile "$scratch"/
  python3 $dir/mutate.py apply "$table" "$id" "$scratch"
  case $? in
    0) ;;
    3)
      [ $dry -eq 1 ] || python3 $dir/mutate.py status "$table" "$id" line-gone
      status=1
      continue
      ;;
    *)
      status=1
      continue
      ;;
  esac
  [ $dry -eq 1 ] && continue

  # RUN THE TEST
  (cd "$scratch" && make --no-print-directory test BUILD=large TEST="$test" OUT="$scratch/out") \
    > "$scratch/run.log" 2>&1
  result=$(grep -E "^(unit|top)-$test " "$scratch/out/results-$test.txt" 2>/dev/null | tail -1)
  log=$scratch/out/unit/$test/sim.log
  [ -d "$scratch/out/unit/$test" ] || log=$scratch/out/top/$test/sim.log

  # Only the testbench's own failure kills a mutant. A build error, a time-out, a crash or a
  # missing result is recorded as such and never counts as a kill.
  if [ -z "$result" ]; then
    outcome=error
  elif [[ $result == *"FAIL build"* ]]; then
    outcome=no-build
  elif [[ $result == *PASS ]]; then
    outcome=survived
  elif grep -qE '^RESULT FAIL|Assertion failed|%Error: [^ ]+\.sv:[0-9]+' "$log" 2>/dev/null; then
    outcome=killed
  elif [[ $result == *"rc=124"* ]]; then
    outcome=timeout
  else
    outcome=error
  fi
  python3 $dir/mutate.py status "$table" "$id" "$outcome"
  echo "mutant $id ($test): $outcome"
done
exit $status
