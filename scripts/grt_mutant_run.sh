#!/usr/bin/env bash
# Run deliberate test bugs
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
usage='usage: grt_mutant_run.sh TABLE... or grt_mutant_run.sh TABLE ID'
[ $# -ge 1 ] || { echo "$usage" >&2; exit 2; }
jobs=${MUTANT_JOBS:-$(($(nproc) / 2))}
limit=${MUTANT_TIMEOUT:-300}
[ "$jobs" -ge 1 ] || jobs=1
export MUTANT_TIMEOUT=$limit
mkdir -p build/logs build/results/mutants

# One unmutated copy serves as the reference of every table
ref=build/mutants/ref

# Build the testbenches of the named tests from an unmutated copy and run the tests on it
reference() {
  echo "building the unmutated reference for $*"
  rm -rf "$ref"
  mkdir -p "$ref"
  cp -r rtl dv "$ref"/
  make -C "$ref" -f "$root/Makefile" --no-print-directory -j "$jobs" JOBS="${REF_JOBS:-2}" \
    TEST_TIMEOUT="$limit" KNOWN_ISSUES= MUTANT=1 "${@/#/test-}" > build/logs/mutant.reference.log 2>&1
  grep -E '^BUILT ' build/logs/mutant.reference.log
  for test in "$@"; do
    echo "reference $test: $(cat "$ref/build/results/test/$test" 2>/dev/null || echo "no result")"
  done
  export MUTANT_REFERENCE=$root/$ref/build
}

# Name the test of a row
row_test() {
  awk -F'\t' -v id="$2" '$1 == id { print $7 }' "$1"
}

# Replace the old text once on its line
apply_fault() {
  python3 - "$@" <<'EOF'
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as source:
    lines = source.readlines()

# Follow the line when edits above it have moved it, as long as the old text is unique
if not 0 < number <= len(lines) or old not in lines[number - 1]:
    matches = [index + 1 for index, line in enumerate(lines) if old in line]
    if len(matches) != 1:
        sys.exit(1)
    number = matches[0]
lines[number - 1] = lines[number - 1].replace(old, new, 1)
with open(path, "w") as source:
    source.writelines(lines)
EOF
}

# Apply one row of a table to a copy of rtl/ and dv/, then build and run its test
run_one() {
  local table=$1 id=$2 label row file line old new test note dir log status verdict start=$SECONDS
  label=$(basename "$table" .tsv)
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  file=$(cut -f2 <<< "$row")
  line=$(cut -f3 <<< "$row")
  old=$(cut -f5 <<< "$row")
  new=$(cut -f6 <<< "$row")
  test=$(cut -f7 <<< "$row")
  note=$(cut -f8 <<< "$row")
  dir=build/mutants/$label/$id
  log=build/logs/mutant.$label.$id.log
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv "$dir"/

  if [ "$(cat "$ref/build/results/test/$test" 2>/dev/null)" != PASS ]; then
    verdict="FAIL test does not pass unmutated"
    echo "$test does not pass without the mutant, see $ref/build/logs/$test.log" > "$log"
  elif ! apply_fault "$dir/$file" "$line" "$old" "$new"; then
    verdict="FAIL old text not on line"
    echo "'$old' not found on $file:$line" > "$log"
  else
    # Rebuild what the fault changed on top of the reference, then run the test in the copy
    make -C "$dir" -f "$root/Makefile" --no-print-directory JOBS=2 TEST_TIMEOUT="$limit" \
      KNOWN_ISSUES= MUTANT=1 REUSE="$MUTANT_REFERENCE" "test-$test" > "$log" 2>&1
    cat "$dir/build/logs/$test.log" >> "$log" 2>/dev/null
    status=$(cat "$dir/build/results/test/$test" 2>/dev/null || echo "FAIL no result")
    case $status in
      PASS) if [[ $note == waived:* ]]; then verdict="PASS survived, $note"; else verdict="FAIL survived"; fi ;;
      "FAIL not built") verdict="FAIL build error"; cat "$dir"/build/logs/build.*.log >> "$log" 2>/dev/null ;;
      "FAIL timeout"*) verdict="FAIL timeout" ;;
      "FAIL no result") verdict="FAIL no result" ;;
      *) verdict="PASS killed" ;;
    esac
    rm -rf "$dir/build"
  fi

  # Record and report
  echo "$verdict" > "build/results/mutants/mutant.$label.$id"
  printf '%-6s mutant %s.%s %s:%s %s -> %s (%s: %s, %d s)\n' "${verdict%% *}" "$label" "$id" "$file" "$line" \
    "'$old'" "'$new'" "$test" "${verdict#* }" $((SECONDS - start))
}

# Run one row alone, with its own reference unless one is given
if [ $# -eq 2 ] && [[ $2 =~ ^[0-9]+$ ]]; then
  [ -n "${MUTANT_REFERENCE:-}" ] || reference "$(row_test "$1" "$2")"
  run_one "$1" "$2"
  exit 0
fi

# Check each table and list its rows
rows=
tests=
for table in "$@"; do
  label=$(basename "$table" .tsv)
  ids=$(awk -F'\t' '$1 ~ /^[0-9]+$/ { print $1 }' "$table")
  if [ -z "$ids" ]; then
    echo "no mutants in $table"
    continue
  fi
  waived=$(awk -F'\t' '$1 ~ /^[0-9]+$/ && $8 ~ /^waived:/' "$table" | wc -l)
  if [ "$waived" -gt 2 ]; then
    echo "FAIL   $waived waived mutants in $table, at most 2 are allowed"
    echo "FAIL $waived waived" > "build/results/mutants/waivers.$label"
  fi
  rows+=$(awk -F'\t' -v table="$table" '$1 ~ /^[0-9]+$/ { print table, $1, $7 }' "$table")$'\n'
  tests+=" $(awk -F'\t' '$1 ~ /^[0-9]+$/ { print $7 }' "$table")"
done
[ -n "${rows//$'\n'/}" ] || exit 0

# Build one reference for every table
# shellcheck disable=SC2086
reference $(tr ' ' '\n' <<< "$tests" | sort -u)

# Run every row of every table in one pool, those of the large testbenches first
# A row that changes a module class header rebuilds its whole testbench, and the top-level
# testbenches take the longest to build and to run, so starting them late would leave a long tail.
echo "running $(grep -c . <<< "$rows") mutants of $*, $jobs at a time"
grep . <<< "$rows" | awk '{ print ($3 ~ /^(tb|tbv|sched|schedv|pair)\./ ? 0 : 1), NR, $1, $2 }' | sort -n -k1,1 -k2,2 \
  | cut -d' ' -f3- | xargs -P "$jobs" -L 1 "$0"

# Summarize each table
for table in "$@"; do
  label=$(basename "$table" .tsv)
  for id in $(awk -F'\t' '$1 ~ /^[0-9]+$/ { print $1 }' "$table"); do
    cut -d' ' -f2- "build/results/mutants/mutant.$label.$id" 2>/dev/null || echo "no result"
  done | sed 's/, waived:.*/, waived/' | sort | uniq -c | sed "s/^ */$(basename "$table"): /"
done
