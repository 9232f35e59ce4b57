#!/usr/bin/env bash
# usage: run.sh [table] [id...]
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${1:-$here/mutants.tsv}
shift || true
only=" $* "
work=$root/build/mutants
suite=$root/dv/tests/suite.txt
timeout=${MUTANT_TIMEOUT:-600}

if [ ! -f "$table" ]; then
  echo "mutants: $table not found"
  exit 1
fi
table=$(cd "$(dirname "$table")" && pwd)/$(basename "$table")
mkdir -p "$work"

image_of() {
  awk -v name="$1" '!/^[[:space:]]*(#|$)/ && $1 == name { print $2 }' "$suite"
}

selected() {
  [ "$only" = "  " ] || [[ "$only" == *" $1 "* ]]
}

# a test must pass on the unchanged design before it can kill anything
baseline_failed=0
tests=$(awk -F'\t' 'NR > 1 && $6 != "-" { print $6 }' "$table" | sort -u)
for test in $tests; do
  image=$(image_of "$test")
  if [ -z "$image" ]; then
    echo "baseline $test: not in $suite"
    baseline_failed=1
    continue
  fi
  make -C "$root" --no-print-directory BUILD=build/mutants/baseline \
    "build/mutants/baseline/sim/$image/sim" > "$work/baseline-$test.build" 2>&1
  (cd "$root" && python3 dv/run_suite.py --suite "$suite" --images build/mutants/baseline/sim \
    --logs build/mutants/baseline/logs --only "$test" --timeout "$timeout" \
    --plusargs +core_patterns=build/mutants/baseline/cores \
    --results "$work/baseline-$test.tsv") > /dev/null 2>&1
  outcome=$(awk -F'\t' '{ print $3 }' "$work/baseline-$test.tsv" 2>/dev/null)
  if [ "$outcome" != "pass" ]; then
    echo "baseline $test: ${outcome:-no result}, so its mutants cannot be judged"
    baseline_failed=1
  fi
done

jobs=${MUTANT_JOBS:-4}

# one row: copy, apply, build the test's image, run the test
judge() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$work/$id result image
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ "$test" = "-" ] || [ -z "$test" ]; then
    echo "no test" > "$dir/outcome"
    return
  fi
  cp -r "$root/rtl" "$dir/rtl"
  for entry in "$root"/*; do
    case $(basename "$entry") in
      rtl | build) ;;
      *) ln -s "$entry" "$dir/$(basename "$entry")" ;;
    esac
  done

  # the test cores do not depend on the design, so every copy shares those of the baseline
  mkdir -p "$dir/build"
  ln -s "$work/baseline/cores" "$dir/build/cores"
  ln -s "$work/baseline/venv" "$dir/build/venv"
  if ! python3 "$here/mutants.py" apply "$dir/$file" "$line" "$old" "$new" > /dev/null 2>&1; then
    result="line gone"
  else
    image=$(image_of "$test")
    if ! make -C "$dir" -f "$root/Makefile" --no-print-directory BUILD=build VERILATOR_JOBS=2 \
      "build/sim/$image/sim" > "$dir/build.out" 2>&1; then
      result="build error"
    else
      (cd "$dir" && python3 "$root/dv/run_suite.py" --suite "$suite" --images build/sim \
        --logs logs --only "$test" --timeout "$timeout" --plusargs +core_patterns=build/cores \
        --results result.tsv) > /dev/null 2>&1
      case $(awk -F'\t' '{ print $3 }' "$dir/result.tsv" 2>/dev/null) in
        fail) result="killed" ;;
        pass) result="survived" ;;
        timeout) result="timeout" ;;
        *) result="no result" ;;
      esac
    fi
  fi
  echo "$result" > "$dir/outcome"
}

ids=()
while IFS=$'\t' read -r -u 3 id file line old new test status; do
  [ "$id" = "id" ] && continue
  selected "$id" || continue
  ids+=("$id")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  judge "$id" "$file" "$line" "$old" "$new" "$test" &
done 3< "$table"
wait

killed=0
survived=0
waived=0
build_errors=0
gone=0
untested=0
results=$work/results.tsv
printf 'id\tresult\n' > "$results"

while IFS=$'\t' read -r -u 3 id file line old new test status; do
  [ "$id" = "id" ] && continue
  selected "$id" || continue
  result=$(cat "$work/$id/outcome" 2>/dev/null || echo "no result")
  case $result in
    killed) killed=$((killed + 1)) ;;
    "build error") build_errors=$((build_errors + 1)) ;;
    "line gone") gone=$((gone + 1)) ;;
    *)
      if [[ "$status" == waived* ]]; then
        waived=$((waived + 1))
        result="$result, $status"
      elif [ "$result" = "no test" ]; then
        untested=$((untested + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
  esac
  printf '%s\t%s\n' "$id" "$result" >> "$results"
  echo "$id $result ($file:$line, ${test:--})"
done 3< "$table"

echo "mutants: $killed killed, $survived survived, $waived waived, $untested without a test, $build_errors build errors, $gone lines gone"
if [ "$build_errors" -ne 0 ] || [ "$gone" -ne 0 ]; then
  echo "mutants: rows with a build error or a lost line leave the table"
fi
if [ "$survived" -ne 0 ] || [ "$untested" -ne 0 ] || [ "$baseline_failed" -ne 0 ] ||
  [ "$build_errors" -ne 0 ] || [ "$gone" -ne 0 ]; then
  exit 1
fi
