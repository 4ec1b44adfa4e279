#!/bin/sh
# Runs each make test target, prints its result, wall and CPU time, and the
# summary line.
# Shared builds (the plane harness, the unit testbenches) are made once first
# with every core; the tests then run side by side, longest first after
# dv/test_times.txt, so the run ends on short tests. A target missing from
# that file is started first. A target listed in dv/known_failures.txt is
# reported as a known failure only when it fails the way its entry says: the
# run finished with its FAIL line, and every ERROR line it printed matches the
# entry's pattern. Any other failure of a listed target fails the run.
: "${JOBS:=2}"
: "${BUILD:=build}"
: "${BUILD_JOBS:=$JOBS}"
mkdir -p "$BUILD/logs"
export SEED BUILD

# Shared builds
if [ -n "$PREBUILD" ]; then
  start=$(date +%s)
  if ! $MAKE --no-print-directory -j "$BUILD_JOBS" $PREBUILD BUILD="$BUILD" >$BUILD/logs/prebuild.log 2>&1; then
    tail -n 30 $BUILD/logs/prebuild.log
    echo "0 passed, $# failed"
    exit 1
  fi
  echo "shared builds: $(( $(date +%s) - start )) s"
fi

# Longest first
for t in "$@"; do rm -f "$BUILD/logs/$t.rc" "$BUILD/logs/$t.seconds" "$BUILD/logs/$t.cpu"; done
for t in "$@"; do
  weight=$(awk -v t="$t" '$1 == t { print $2; exit }' dv/test_times.txt 2>/dev/null)
  echo "${weight:-999999} $t"
done | sort -k1,1nr -k2 | cut -d' ' -f2 | xargs -P "$JOBS" -I{} sh -c '
  start=$(date +%s)
  $MAKE --no-print-directory {} SEED="$SEED" BUILD="$BUILD" >$BUILD/logs/{}.log 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  times >$BUILD/logs/{}.times
  cpu=$(sed -n "2s/m/ /gp" $BUILD/logs/{}.times | awk "{ print int(\$1 * 60 + \$2 + \$3 * 60 + \$4 + 0.5) }")
  echo "wall time: $seconds s, CPU time: $cpu s" >>$BUILD/logs/{}.log
  echo $seconds >$BUILD/logs/{}.seconds
  echo $cpu >$BUILD/logs/{}.cpu
  echo $rc >$BUILD/logs/{}.rc'

# A listed failure counts only with the run's FAIL line and at least one
# ERROR line, every one of which matches the entry's pattern
expected_failure() {
  pattern=$(echo "$1" | cut -d'|' -f2 | sed 's/^ //; s/ $//')
  [ -n "$pattern" ] || return 1
  grep -q '^glc_harness: FAIL' "$2" || return 1
  errors=$(grep '^ERROR ' "$2" | grep -v '^ERROR further errors are counted')
  [ -n "$errors" ] || return 1
  ! echo "$errors" | grep -v -E -q -- "$pattern"
}

# Summary in the order given
pass=0
fail=0
known=0
: >$BUILD/logs/test_times.txt
for t in "$@"; do
  entry=
  log="$BUILD/logs/$t.log"
  rc=$(cat "$BUILD/logs/$t.rc" 2>/dev/null || echo 1)
  seconds=$(cat "$BUILD/logs/$t.seconds" 2>/dev/null || echo "?")
  cpu=$(cat "$BUILD/logs/$t.cpu" 2>/dev/null || echo "?")
  echo "$t $cpu $seconds" >>$BUILD/logs/test_times.txt
  if [ "$rc" -eq 0 ]; then
    echo "PASS $t ($seconds s, CPU $cpu s)"
    pass=$((pass + 1))
  elif entry=$(grep "^$t |" dv/known_failures.txt 2>/dev/null) && expected_failure "$entry" "$log"; then
    echo "KNOWN-FAIL $t ($seconds s, CPU $cpu s): $(echo "$entry" | cut -d'|' -f3- | sed 's/^ //')"
    tail -n 3 "$log" | sed 's/^/    /'
    known=$((known + 1))
  else
    [ -n "$entry" ] && echo "    $t is a known failure, but did not fail the way its entry says"
    echo "FAIL $t ($seconds s, CPU $cpu s)"
    tail -n 30 "$log" | sed 's/^/    /'
    fail=$((fail + 1))
  fi
done
echo "known failures: $known"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
