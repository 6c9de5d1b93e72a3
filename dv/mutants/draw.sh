#!/usr/bin/env bash
# Usage: dv/mutants/draw.sh [-f FILE]... [PER_CLASS [CLASS]]
# -f limits the draw to the named files of rtl/.
set -euo pipefail
cd "$(dirname "$0")/../.."

files=()
while [ "${1:-}" = "-f" ]; do
  files+=("$2")
  shift 2
done

dir=dv/mutants
table=$dir/table.tsv
source=$dir/random_source.bin
per_class=${1:-15}
classes=${2:-control datapath}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# FIXED RANDOM SOURCE
# Committed, and rebuilt the same way if missing, so shuf gives the same draw on every host.
if [ ! -f "$source" ]; then
  python3 -c 'import hashlib, sys; sys.stdout.buffer.write(b"".join(hashlib.sha256(b"fgr mutants %d" % i).digest() for i in range(128)))' > "$source"
fi

# CANDIDATE LINES
# mutate.py lists every line of rtl/ (rtl/pkg, rtl/lib/sram and generated tables left out) that
# holds an operator of the list, outside comments, assertions, port lists, declarations, loop
# headers, instance parameters and the reset test itself. A line is control when it is in
# rtl/ctl, is an if or case condition, or assigns a signal whose name contains state, cnt,
# count, vld, valid, ready, rdy, ptr, busy, done, pend, first, last, start, flag, sel, _en or
# _we. Every other line is datapath.
python3 $dir/mutate.py list . > "$work/all.tsv"
if [ ${#files[@]} -gt 0 ]; then
  printf '%s\n' "${files[@]}" > "$work/files.txt"
  awk -F'\t' 'FILENAME == ARGV[1] { keep[$1] = 1; next } $2 in keep' "$work/files.txt" "$work/all.tsv" \
    > "$work/kept.tsv"
  mv "$work/kept.tsv" "$work/all.tsv"
fi

# Lines already in the table are never drawn again.
if [ -f "$table" ]; then
  awk -F'\t' '!/^#/ {print $3 "\t" $5}' "$table" > "$work/drawn.tsv"
else
  : > "$work/drawn.tsv"
  {
    printf '# Deliberate test bugs for the mutation run. Each is applied to a copy of the repository by\n'
    printf '# dv/mutants/run.sh and never to the product. Rows are only added by later draws.\n'
    printf '# id\tclass\tfile\tline\told\tnew\ttest\tstatus\n'
  } > "$table"
fi
awk -F'\t' 'FILENAME == ARGV[1] { drawn[$1 "\t" $2] = 1; next } !(($2 "\t" $4) in drawn)' \
  "$work/drawn.tsv" "$work/all.tsv" > "$work/open.tsv"

# DRAW
last=$(awk -F'\t' '!/^#/ {sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0} END {print n + 0}' "$table")
for class in $classes; do
  awk -F'\t' -v class=$class '$1 == class' "$work/open.tsv" \
    | shuf -n "$per_class" --random-source="$source"
done | while IFS=$'\t' read -r class file line old new test; do
  last=$((last + 1))
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$last" "$class" "$file" "$line" "$old" "$new" "$test"
done >> "$table"

awk -F'\t' '!/^#/ {count[$2]++} END {for (c in count) print c, count[c]}' "$table"
