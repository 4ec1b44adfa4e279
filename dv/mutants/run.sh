#!/usr/bin/env bash
# Runs every mutant of an enabled unit against its test, each in a copy of the tree.
# MUTANT_IDS="M31 M32" runs only the listed rows. Rows start longest test
# first after dv/test_times.txt.
# A mutant is killed when its test fails. A mutant that the design lint
# refuses does not build and leaves the table, whatever its test gave; a
# mutant that the design lint takes but the testbench build refuses, and a
# wall-clock time-out, are reported, are not kills and fail the run.
set -uo pipefail
build_root=${BUILD:-build}
build=$build_root/mutants
jobs=${JOBS:-2}
limit=${MUTANT_TIMEOUT:-900}
build_limit=${MUTANT_BUILD_TIMEOUT:-3600}
table=dv/mutants/mutants.tsv

# MUTANT_COVERAGE=1 builds each row's testbench with coverage counters, as CI
# builds its models, so that every model file the mutant does not change
# comes from the compiler cache. A row never writes coverage data.
coverage=${MUTANT_COVERAGE:-0}
unset GLC_COVERAGE_DIR

# With counters a row builds in the folder that the coverage builds use,
# build/coverage, because the compiler cache keys a file on its paths
# relative to the tree. Built in build/, a home tracker smoke row missed on
# 28 of its 63 compiles where the mutant had changed one file.
row_build_dir=build
[ "$coverage" = 1 ] && row_build_dir=build/coverage

# A mutant that changes its model's header makes every file of the model
# compile again, so the cache does not help its row. The rows of
# dv/mutants/header_rows.txt build at -O0, which compiles faster, and their
# tests still stop at the first error within seconds.
header_rows=dv/mutants/header_rows.txt
quick_opt="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

mkdir -p "$build"
rm -f "$build"/*.result

# CPU seconds of a finished subshell, from the second line of its times
cpu_seconds() {
  [ -s "$1" ] || { echo "-"; return; }
  sed -n '2s/m/ /gp' "$1" | awk '{ print int($1 * 60 + $2 + $3 * 60 + $4 + 0.5) }'
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$build/$id
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  tar -cf - --exclude=./build --exclude="./$build_root" --exclude=./.git . | tar -xf - -C "$dir/tree"
  if [ "$(sed -n "${line}p" "$dir/tree/$file")" != "$old" ]; then
    echo "$id GONE $file:$line no longer holds the drawn text" >"$build/$id.result"
    return
  fi
  NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
    "$dir/tree/$file" >"$dir/mutated" && mv "$dir/mutated" "$dir/tree/$file"

  # Built means the design lint of the whole design accepts the mutated tree.
  # The design lint spends most of its time waiting rather than computing,
  # so it runs beside the row's build, and its verdict comes first. A row
  # that it refuses runs no test, because such a mutant can hang its test
  # until the time limit (a loop that never ends, for example).
  # The lint runs at the layout size, which differs from the full size only
  # in its counts and depths and takes a third of the CPU time.
  (cd "$dir/tree" && make --no-print-directory elab SIZES=pnr >"../lint.log" 2>&1; rc=$?; times >../lint.times; exit $rc) &
  local lint=$!
  local verdict
  verdict=$(row_build "$id" "$dir" "$test")
  if ! wait $lint; then
    echo "$id NOBUILD $file:$line (CPU s: lint $(cpu_seconds "$dir/lint.times"), build $(cpu_seconds "$dir/build.times"))" \
      >"$build/$id.result"
    return
  fi
  [ -n "$verdict" ] || verdict=$(row_test "$id" "$dir" "$test")
  echo "$verdict (CPU s: lint $(cpu_seconds "$dir/lint.times"), build $(cpu_seconds "$dir/build.times"), test $(cpu_seconds "$dir/test.times"))" \
    >"$build/$id.result"
  case $verdict in
    *" KILLED "*) rm -rf "$dir/tree" ;;
  esac
}

# Optimization of a header row
row_opt() {
  if grep -qx "$1" "$header_rows" 2>/dev/null; then echo "UNIT_OPT=$quick_opt"; fi
}

# The test's builds come first, outside the test's time limit, so that a slow
# build on a busy machine is not taken for a hang. They compile through the
# shared compiler cache. A mutant that does not build is not a kill. Only a
# failed build prints a verdict.
row_build() {
  local id=$1 dir=$2 test=$3
  local builds rc opt
  opt=$(row_opt "$id")
  builds=$(cd "$dir/tree" && make -pq "$test" BUILD="$row_build_dir" 2>/dev/null | sed -n "s/^$test: *//p" | head -n 1)
  if [ -n "$builds" ]; then
    (cd "$dir/tree" && timeout "$build_limit" make --no-print-directory -j 2 $builds BUILD="$row_build_dir" COVERAGE="$coverage" ${opt:+"$opt"} >"../build.log" 2>&1
     rc=$?; times >../build.times; exit $rc)
    rc=$?
    if [ $rc -ne 0 ]; then
      echo "$id $([ $rc -eq 124 ] && echo TIMEOUT || echo BUILDFAIL) $test (build)"
    fi
  fi
}

row_test() {
  local id=$1 dir=$2 test=$3
  local rc opt
  opt=$(row_opt "$id")
  (cd "$dir/tree" && timeout "$limit" make --no-print-directory "$test" SEED="${SEED:-1}" BUILD="$row_build_dir" COVERAGE="$coverage" ${opt:+"$opt"} >"../test.log" 2>&1
   rc=$?; times >../test.times; exit $rc)
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "$id TIMEOUT $test"
  elif [ $rc -ne 0 ]; then
    echo "$id KILLED $test"
  else
    echo "$id SURVIVED $test"
  fi
}
export -f cpu_seconds run_one row_opt row_build row_test
export build build_root limit build_limit coverage row_build_dir header_rows quick_opt

# Rows of the units whose own tests pass, longest test first
grep -v '^#' "$table" | while IFS=$'\t' read -r id unit file line old new test; do
  if [ -n "${MUTANT_IDS:-}" ] && [[ " $MUTANT_IDS " != *" $id "* ]]; then
    continue
  fi
  if grep -qx "$unit" dv/mutants/enabled_units.txt; then
    weight=$(awk -v t="$test" '$1 == t { print $2; exit }' dv/test_times.txt 2>/dev/null)
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "${weight:-999999}" "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  fi
done | sort -t $'\t' -k1,1nr -k2,2 | while IFS=$'\t' read -r _ id unit file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -r -n 7 -P "$jobs" bash -c 'run_one "$@"' _

killed=0
bad=0
left=0
for result in "$build"/*.result; do
  [ -e "$result" ] || continue
  cat "$result"
  read -r id verdict _ <"$result"
  case $verdict in
    KILLED) killed=$((killed + 1)) ;;
    GONE | NOBUILD) left=$((left + 1)) ;;
    SURVIVED)
      if grep -q "^$id	" dv/mutants/equivalent.tsv 2>/dev/null; then
        echo "  proved equivalent: $(grep "^$id	" dv/mutants/equivalent.tsv | cut -f2 | cut -d: -f1)"
      elif grep -q "^$id	" dv/mutants/waivers.tsv 2>/dev/null; then
        echo "  waived: $(grep "^$id	" dv/mutants/waivers.tsv | cut -f2)"
      else
        bad=$((bad + 1))
      fi
      ;;
    *) bad=$((bad + 1)) ;;
  esac
done
echo "mutants: $killed killed, $bad not killed, $left out of the table (line gone or does not build)"
[ "$bad" -eq 0 ]
