#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [-n] ID...          run rows one after another and record their status
#        dv/mutants/run.sh -c [-j N] ID...|all  run rows in parallel for CI, the table untouched
# -n applies the mutant and prints its diff only.
set -uo pipefail
cd "$(dirname "$0")/../.."

dir=dv/mutants
table=$dir/table.tsv
known=dv/tests/known_failures.txt
out=$PWD/build/mutants
mode=record
jobs=4
case "${1:-}" in
  -n)
    mode=dry
    shift
    ;;
  -c)
    mode=ci
    shift
    if [ "${1:-}" = "-j" ]; then
      jobs=$2
      shift 2
    fi
    ;;
  --one)
    mode=one
    shift
    ;;
esac
[ $# -gt 0 ] || { echo "usage: $0 [-n] ID... | $0 -c [-j N] ID...|all"; exit 2; }

field() {
  grep -v '^#' "$table" | awk -F'\t' -v id="$1" -v n="$2" '$1 == id {print $n}'
}

# A test written as NAME:BUILD runs in that build, because a unit whose large bench is a known
# failure would otherwise kill every mutant.
test_name() {
  local test
  test=$(field "$1" 7)
  echo "${test%%:*}"
}

test_build() {
  local test
  test=$(field "$1" 7)
  if [[ $test == *:* ]]; then echo "${test#*:}"; else echo large; fi
}

# The proof script of a row, a miter script ahead of an eqy script, or nothing.
proof_script() {
  if [ -f "$dir/sec/$1.sec" ]; then
    echo "$dir/sec/$1.sec"
  elif [ -f "$dir/eqy/$1.eqy" ]; then
    echo "$dir/eqy/$1.eqy"
  fi
}

# ONE MUTANT
# Prints the outcome and leaves it in build/mutants/<id>/outcome. A row with a committed proof
# script is decided by its proof, because an equivalent mutant survives every test.
run_one() {
  local id=$1 test build scratch result log outcome script
  test=$(test_name "$id")
  build=$(test_build "$id")
  scratch=$out/$id
  rm -rf "$scratch"
  mkdir -p "$scratch"

  # COPY AND APPLY
  # The Makefile includes syn/flow.mk, so syn/ is copied with rtl/ and dv/.
  cp -r rtl dv syn Makefile "$scratch"/
  python3 $dir/mutate.py apply "$table" "$id" "$scratch" > "$scratch/diff.txt"
  case $? in
    0) ;;
    3) outcome=line-gone ;;
    *) outcome=error ;;
  esac
  if [ -n "${outcome:-}" ]; then
    echo "$outcome" > "$scratch/outcome"
    echo "$outcome"
    return
  fi

  # PROOF
  # A miter script is run by sby and an eqy script by eqy. CI runs the proof only once it has
  # passed, so an unfinished proof never holds CI up.
  script=$(proof_script "$id")
  if [ -n "$script" ] && { [ $mode != one ] || [ "$(field "$id" 8)" = equivalent ]; }; then
    if [[ $script == *.sec ]]; then
      python3 $dir/sec.py "$PWD" "$scratch" "$script" "$scratch/sec" > "$scratch/sec.log" 2>&1
    else
      sed -e "s#@GOLD@#$PWD#g" -e "s#@GATE@#$scratch#g" "$script" > "$scratch/$id.eqy"
      (cd "$scratch" && eqy -f -j 2 -d eqy "$id.eqy") > "$scratch/eqy.log" 2>&1 \
        && grep -q 'DONE (PASS' "$scratch/eqy.log"
    fi
    if [ $? -eq 0 ]; then outcome=equivalent; else outcome=not-proved; fi
    echo "$outcome" > "$scratch/outcome"
    echo "$outcome"
    return
  fi

  # RUN THE TEST
  (cd "$scratch" && make --no-print-directory test BUILD="$build" TEST="$test" OUT="$scratch/out") \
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
  echo "$outcome" > "$scratch/outcome"
  echo "$outcome"
}

check_id() {
  [ -n "$(field "$1" 1)" ] || { echo "mutant $1: not in the table"; return 1; }
}

case $mode in
  one)
    run_one "$1" > /dev/null
    exit 0
    ;;

  dry)
    status=0
    for id in "$@"; do
      check_id "$id" || { status=1; continue; }
      scratch=$out/$id
      rm -rf "$scratch"
      mkdir -p "$scratch"
      cp -r rtl dv syn Makefile "$scratch"/
      python3 $dir/mutate.py apply "$table" "$id" "$scratch" || status=1
    done
    exit $status
    ;;

  record)
    status=0
    for id in "$@"; do
      check_id "$id" || { status=1; continue; }
      if [ "$(field "$id" 8)" = waived ]; then
        echo "mutant $id: waived, $(field "$id" 9)"
        continue
      fi
      outcome=$(run_one "$id")
      python3 $dir/mutate.py status "$table" "$id" "$outcome"
      echo "mutant $id ($(field "$id" 7)): $outcome"
      case $outcome in killed | equivalent) ;; *) status=1 ;; esac
    done
    exit $status
    ;;
esac

# CI
# Every row runs, the waived ones too, so that a waived row that a test now kills is seen.
# A row whose unit test is a known failure of its build is skipped with the reason. Every
# other row must be killed, or proved equivalent by its committed proof script.
if [ "$*" = all ]; then
  set -- $(grep -v '^#' "$table" | cut -f1)
fi
mkdir -p "$out"
ci=$out/ci.txt
: > "$ci"
run=()
status=0
for id in "$@"; do
  if ! check_id "$id"; then
    echo "$id	missing	not in the table" >> "$ci"
    status=1
    continue
  fi
  test=$(test_name "$id")
  build=$(test_build "$id")
  reason=$(awk -v b="$build" -v t="$test" '!/^#/ && $1 == b && $2 == t {$1 = $2 = ""; sub(/^ +/, ""); print; exit}' \
    "$known" 2>/dev/null)
  if [ -n "$reason" ]; then
    echo "$id	skipped	$test is a known failure of the $build build: $reason" >> "$ci"
  else
    run+=("$id")
  fi
done

# Proofs and the rows of the larger benches start first, so that the run does not end
# on one long row while the other slots are idle.
rank() {
  if [ -n "$(proof_script "$1")" ] && [ "$(field "$1" 8)" = equivalent ]; then
    echo 0
    return
  fi
  case $(test_name "$1") in
    eq | sync) echo 1 ;;
    est | ctl | det) echo 2 ;;
    *) echo 3 ;;
  esac
}

start=$SECONDS
for id in "${run[@]}"; do
  echo "$(rank "$id") $id"
done | sort -s -k1,1n | cut -d' ' -f2 | xargs -r -P "$jobs" -I{} "$PWD/$dir/run.sh" --one {}
# A row recorded as survived that survives again is an open survivor, listed in the README's
# known issues. It is reported apart and does not fail CI, as a known test failure does not.
for id in "${run[@]}"; do
  outcome=$(cat "$out/$id/outcome" 2>/dev/null || echo error)
  [ "$outcome" = survived ] && [ "$(field "$id" 8)" = survived ] && outcome=survived-listed
  [ "$outcome" = survived ] && [ "$(field "$id" 8)" = waived ] && outcome=waived
  echo "$id	$outcome	$(field "$id" 7)" >> "$ci"
done

sort -o "$ci" "$ci"
cat "$ci"
count() { awk -F'\t' -v o="$1" '$2 == o' "$ci" | wc -l; }
bad=$(awk -F'\t' '$2 != "killed" && $2 != "equivalent" && $2 != "waived" && $2 != "skipped" &&
  $2 != "survived-listed"' "$ci" | wc -l)
echo "mutants: $(grep -vc '^#' "$table") rows, ${#run[@]} run in $((SECONDS - start)) s:" \
  "$(count killed) killed, $(count equivalent) proved equivalent, $(count waived) waived," \
  "$(count survived-listed) listed survivors, $(count skipped) skipped, $bad other;" \
  "outcomes in $ci"
[ "$bad" -eq 0 ] && [ $status -eq 0 ]
