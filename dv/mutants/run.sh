#!/usr/bin/env bash
# usage: run.sh [table] [id...]
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
# build folder of the make call, relative to the repository
build=${BUILD:-build}
case $build in
  /*) ;;
  *) build=$root/$build ;;
esac
export BUILD=$build
work=$build/mutants
suite=$root/dv/tests/suite.txt
# every test ends at its own cycle watchdog, so this limit only catches a run that stops
# advancing time. a row that reaches it counts as survived.
timeout=${MUTANT_TIMEOUT:-300}
jobs=${MUTANT_JOBS:-$(nproc)}
# under a calling make's job server the builds and rows take its job slots instead of their own
jobs_flag=-j$jobs
if [[ "${MAKEFLAGS:-}" == *jobserver* ]]; then
  jobs_flag=
fi

image_of() {
  awk -v name="$1" '!/^[[:space:]]*(#|$)/ && $1 == name { print $2 }' "$suite"
}

build_image() {
  local dir=$1 image=$2
  shift 2
  make -C "$dir" -f "$root/Makefile" --no-print-directory BUILD=build COVERAGE=0 RUNTIME_DIR="$build/sim/runtime" \
    "$@" "build/sim/$image/sim" >> "$dir/build.out" 2>&1
}

# one row: copy, apply, rebuild the test's image from the unchanged one, run the test
judge() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$work/$id result image start built folders folder library depend
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ "$test" = "-" ] || [ -z "$test" ]; then
    echo "no test" > "$dir/outcome"
    return
  fi
  cp -r "$root/rtl" "$dir/rtl"
  for entry in "$root"/*; do
    case $entry in
      "$root/rtl" | "$root/build" | "$build") ;;
      *) ln -s "$entry" "$dir/$(basename "$entry")" ;;
    esac
  done

  # the test cores do not depend on the design, so every copy shares those of the main build
  mkdir -p "$dir/build/sim"
  ln -s "$build/cores" "$dir/build/cores"
  ln -s "$build/venv" "$dir/build/venv"
  if ! python3 "$here/mutants.py" apply "$dir/$file" "$line" "$old" "$new" > /dev/null 2>&1; then
    echo "line gone" > "$dir/outcome"
    return
  fi

  # the image folder starts as a copy of the unchanged one, so only the c++ files whose text the
  # fault changes are compiled again. a fault that changes a header is built whole instead, and
  # without optimization, because an optimized compile of every file outlasts the slower test.
  image=$(image_of "$test")
  start=$SECONDS

  # the image and the libraries it links from the same folder
  folders=("$image")
  for library in $(grep -ho "$build/sim/[^/ ]*/lib[^/ ]*\.a" "$build/sim/$image"/*.mk 2> /dev/null | sort -u); do
    library=${library#"$build/sim/"}
    folders+=("${library%%/*}")
  done
  # the precompiled headers are most of an image folder's size, so they are linked, not copied.
  # a changed header sends the row to a whole rebuild, which removes the links before it compiles,
  # so the baseline's headers are never written through them.
  for folder in "${folders[@]}"; do
    [ -d "$build/sim/$folder" ] || continue
    mkdir -p "$dir/build/sim/$folder"
    find "$build/sim/$folder" -mindepth 1 -maxdepth 1 ! -name '*.gch' -exec cp -rp -t "$dir/build/sim/$folder" {} +
    for header in "$build/sim/$folder"/*.gch; do
      [ -e "$header" ] || continue
      ln "$header" "$dir/build/sim/$folder/" 2> /dev/null || cp -p "$header" "$dir/build/sim/$folder/"
    done
    # dependency files may name sources relative to the baseline folder
    for depend in $(grep -l '\.\./' "$dir/build/sim/$folder"/*.d 2> /dev/null); do
      rm -f "$depend" "${depend%.d}.o"
    done
  done
  if ! build_image "$dir" "$image" VERILATOR="bash $here/run.sh --verilate"; then
    for folder in "${folders[@]}"; do
      rm -rf "${dir:?}/build/sim/$folder"
    done
    echo "whole rebuild" >> "$dir/build.out"
  fi
  if [ ! -x "$dir/build/sim/$image/sim" ] && ! build_image "$dir" "$image" SIM_OPT=-O0; then
    result="build error"
  else
    built=$SECONDS
    (cd "$dir" && python3 "$root/dv/run_suite.py" --suite "$suite" --images build/sim \
      --logs logs --only "$test" --timeout "$timeout" --plusargs +core_patterns=build/cores \
      --results result.tsv) > "$dir/run.out" 2>&1
    case $(awk -F'\t' '{ print $3 }' "$dir/result.tsv" 2>/dev/null) in
      fail) result="killed" ;;
      pass) result="survived" ;;
      timeout) result="timeout" ;;
      *) result="no result" ;;
    esac
    echo "$((built - start)) $((SECONDS - built))" > "$dir/seconds"
  fi
  echo "$result" > "$dir/outcome"
}

# a surviving row marked equivalent is proved again with eqy, the unchanged file against the
# mutated copy, with the file's module as the top and the packages of the rtl list before it
prove_equivalent() {
  local id=$1 file=$2 dir=$work/$1 module packages
  module=$(basename "$file" .sv)
  packages=$(grep '_pkg\.sv$' "$root/rtl/enf_rtl.f" | sed "s#^#$root/#" | tr '\n' ' ')
  mkdir -p "$dir/eqy"
  {
    for side in gold gate; do
      echo "[$side]"
      echo "read_slang $packages$([ "$side" = gold ] && echo "$root" || echo "$dir")/$file --top $module"
      echo "prep -top $module"
      echo "memory_map"
      echo "opt_clean"
    done
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 1"
  } > "$dir/eqy/$id.eqy"
  (cd "$dir/eqy" && timeout 600 eqy -f "$id.eqy" > eqy.log 2>&1)
}

# verilator rewrites every output, so those whose code is unchanged get their old times back.
# comments are left out of the comparison, because they name the source files by the path of
# the build folder. a changed header fails the step, because the objects of the copy no longer
# match it.
same_code() {
  cmp -s "$1" "$2" ||
    diff -q <(grep -v '^[[:space:]]*//' "$1") <(grep -v '^[[:space:]]*//' "$2") > /dev/null 2>&1
}

if [ "${1:-}" = "--verilate" ]; then
  shift
  mdir=
  previous=
  for argument in "$@"; do
    [ "$previous" = "--Mdir" ] && mdir=$argument
    previous=$argument
  done
  saved=$mdir.unchanged
  rm -rf "$saved"
  mkdir -p "$saved"
  cp -p "$mdir"/*.cpp "$mdir"/*.h "$saved"/ 2> /dev/null
  verilator "$@"
  status=$?
  for new in "$mdir"/*.h; do
    same_code "$new" "$saved/${new##*/}" || status=1
  done
  if [ "$status" -eq 0 ]; then
    for old in "$saved"/*; do
      if same_code "$old" "$mdir/${old##*/}"; then
        touch -r "$old" "$mdir/${old##*/}"
      fi
    done
  fi
  rm -rf "$saved"
  exit $status
fi

# a row judged as one job of the make below
if [ "${1:-}" = "--row" ]; then
  table=$2
  while IFS=$'\t' read -r id file line old new test status; do
    if [ "$id" = "$3" ]; then
      judge "$id" "$file" "$line" "$old" "$new" "$test"
      if [[ "$status" == equivalent* ]] && [ "$(cat "$work/$id/outcome")" = "survived" ] &&
        prove_equivalent "$id" "$file"; then
        touch "$work/$id/proved"
      fi
      # the copy of a judged row is removed, so that the rows in flight bound the disk they take
      if [ -z "${MUTANT_KEEP:-}" ]; then
        rm -rf "${work:?}/$id/build" "${work:?}/$id/rtl"
      fi
      exit 0
    fi
  done < "$table"
  exit 1
fi

table=${1:-$here/mutants.tsv}
shift || true
only=" $* "

selected() {
  [ "$only" = "  " ] || [[ "$only" == *" $1 "* ]]
}

if [ ! -f "$table" ]; then
  echo "mutants: $table not found"
  exit 1
fi
table=$(cd "$(dirname "$table")" && pwd)/$(basename "$table")
mkdir -p "$work"

# the baseline is the main build without coverage. make test COVERAGE=1 builds other images, so
# in ci the images of the tests named here are built at this point
tests=$(while IFS=$'\t' read -r id file line old new test status; do
  if [ "$id" != "id" ] && [ "$test" != "-" ] && [ -n "$test" ] && selected "$id"; then
    echo "$test"
  fi
done < "$table" | sort -u)
images=()
only_tests=()
for test in $tests; do
  image=$(image_of "$test")
  if [ -n "$image" ]; then
    images+=("$build/sim/$image/sim")
    only_tests+=(--only "$test")
  fi
done
# top-level tests read the expected core responses at run time
if [[ " ${images[*]} " == *"/sim/top_"* ]]; then
  images+=(cores)
fi
make -C "$root" $jobs_flag --no-print-directory BUILD="$build" COVERAGE=0 $(printf '%s\n' "${images[@]}" | sort -u) \
  > "$work/baseline.build" 2>&1
(cd "$root" && python3 dv/run_suite.py --suite "$suite" --images "$build/sim" --logs "$work/baseline" \
  "${only_tests[@]}" --jobs "$jobs" --timeout "$timeout" --plusargs +core_patterns="$build/cores" \
  --results "$work/baseline.tsv") > /dev/null 2>&1

# a test must pass on the unchanged design before it can kill anything
baseline_failed=0
for test in $tests; do
  if [ -z "$(image_of "$test")" ]; then
    echo "baseline $test: not in $suite"
    baseline_failed=1
    continue
  fi
  outcome=$(awk -F'\t' -v name="$test" '$1 == name { print $3 }' "$work/baseline.tsv" 2>/dev/null)
  if [ "$outcome" != "pass" ]; then
    echo "baseline $test: ${outcome:-no result}, so its mutants cannot be judged"
    baseline_failed=1
  fi
done

# rows run as jobs of one make, so their c++ compiles share the machine's cores. rows of the
# largest images start first, so the small ones fill the cores at the end.
ids=()
while IFS=$'\t' read -r -u 3 id file line old new test status; do
  [ "$id" = "id" ] && continue
  selected "$id" || continue
  image=$(image_of "$test")
  size=$(find "$build/sim/${image:-none}" -maxdepth 1 -name '*.cpp' 2> /dev/null | wc -l)
  ids+=("$size $id")
done 3< "$table"
if [ "${#ids[@]}" -ne 0 ]; then
  mapfile -t ids < <(printf '%s\n' "${ids[@]}" | sort -s -k1,1nr | cut -d' ' -f2)
fi

{
  echo "all: ${ids[*]/%/.row}"
  echo "%.row:"
  printf '\t+@bash %q --row %q $*\n' "$here/run.sh" "$table"
} > "$work/rows.mk"
make $jobs_flag --no-print-directory -f "$work/rows.mk" > "$work/rows.log" 2>&1

killed=0
survived=0
waived=0
proved=0
build_errors=0
gone=0
untested=0
results=$work/results.tsv
problems=()
printf 'id\tresult\tbuild_seconds\ttest_seconds\n' > "$results"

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
      elif [[ "$status" == equivalent* ]] && [ "$result" = "survived" ] &&
        [ -f "$work/$id/proved" ]; then
        proved=$((proved + 1))
        result="survived, proved equivalent by eqy"
      elif [ "$result" = "no test" ]; then
        untested=$((untested + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
  esac
  seconds=$(tr ' ' '\t' 2> /dev/null < "$work/$id/seconds" || printf -- '-\t-')
  printf '%s\t%s\t%s\n' "$id" "$result" "$seconds" >> "$results"
  echo "$id $result ($file:$line, ${test:--})"
  case $result in
    "build error" | "no result"*) problems+=("$id") ;;
  esac
done 3< "$table"

# the last lines of the build or run of each row without a verdict
for id in "${problems[@]}"; do
  for log in "$work/$id/build.out" "$work/$id/run.out"; do
    [ -s "$log" ] || continue
    tail -n 4 "$log" | sed "s#^#  $id ${log##*/}: #"
  done
done
if [ "${#problems[@]}" -ne 0 ]; then
  df -h "$build" | sed 's/^/  disk: /'
fi

echo "mutants: $killed killed, $survived survived, $proved proved equivalent, $waived waived, $untested without a test, $build_errors build errors, $gone lines gone"
if [ "$build_errors" -ne 0 ] || [ "$gone" -ne 0 ]; then
  echo "mutants: rows with a build error or a lost line leave the table"
fi
if [ "$survived" -ne 0 ] || [ "$untested" -ne 0 ] || [ "$baseline_failed" -ne 0 ] ||
  [ "$build_errors" -ne 0 ] || [ "$gone" -ne 0 ]; then
  exit 1
fi
