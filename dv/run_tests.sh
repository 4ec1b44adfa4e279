#!/bin/sh
# Runs each make test target, prints its result, wall and CPU time, and the
# summary line.
# Shared builds (the plane harness, the unit testbenches) are made once first
# with every core; the tests then run side by side, longest first after
# dv/test_times.txt, so the run ends on short tests. A target missing from
# that file is started first. A failing target listed in
# dv/known_failures.txt is a known failure only when it failed the way its
# entry says (expected_failure below), and any other failure of it fails the
# run.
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

# What a failing check prints, by bench. The plane harness and most unit
# benches start the line with ERROR, the others with the cycle or the case.
error_lines() {
  case $1 in
    test-ht-smoke) echo '^MISMATCH at cycle [0-9]+: ' ;;
    test-rt-smoke | test-sp-smoke) echo '^cycle [0-9]+: ' ;;
    test-rt-push) echo '^[^ ].*, cycle [0-9]+: ' ;;
    *) echo '^ERROR ' ;;
  esac
}

# A listed failure is taken only when the target stopped on its own checks.
# Every program the target ran must have ended with its verdict line, the
# failing verdicts must count exactly as many errors as the log prints, and
# every one of those lines must match the entry's pattern. A crash, a
# simulator or assertion error, a build or make error, a time-out or
# watchdog, a missed push target that was not measured, or a harness message
# outside its usual lines refuses the entry whatever the pattern says. So
# does a run that counts more errors than it printed, because the rest could
# be anything.
expected_failure() {
  test=$1 log=$3
  # The pattern goes through the environment, where awk keeps its backslashes
  export PATTERN="$2"
  if [ -z "$PATTERN" ] || awk 'BEGIN { exit !("" ~ ENVIRON["PATTERN"]) }'; then
    echo "    the entry of $test has no pattern or one that matches an empty line, so it would take any error"
    return 1
  fi
  awk -v test="$test" -v errors="$(error_lines "$test")" '
    BEGIN { pattern = ENVIRON["PATTERN"] }
    function refuse(why) { if (!reason) reason = why " (line " FNR ": " $0 ")" }
    function counted(text) { match(text, /[0-9]+/); return substr(text, RSTART, RLENGTH) + 0 }

    # Crashes, simulator errors, assertions and failed builds
    /Segmentation fault|Aborted|Killed|Terminated|Bus error|Floating point exception|Illegal instruction|core dumped/ { refuse("crash") }
    /terminate called|std::bad_alloc|Assertion .* failed/ { refuse("crash") }
    /%Error|%Fatal|%Warning/ { refuse("Verilator or assertion error") }
    /^make(\[[0-9]+\])?: \*\*\* / && $0 !~ ("^make: \\*\\*\\* \\[[^]]*: " test "\\] Error 1$") { refuse("make error") }

    # Plane harness: each run opens with its configuration and ends with its verdict
    /^glc_harness: / {
      if ($0 ~ /^glc_harness: [0-9]+ sockets, /) starts++
      else if ($0 ~ /^glc_harness: (PASS|FAIL) .* errors=[0-9]+/) {
        ends++; verdicts++
        if ($0 ~ /^glc_harness: FAIL /) { failed++; t = $0; sub(/.* errors=/, "", t); expected += counted(t) }
      }
      else if ($0 !~ /^glc_harness: ([0-9]+ plane cycles in |test mode |targets (met|missed), )/) refuse("harness message")
      next
    }
    /^Targets: not measured/ { refuse("push targets not measured") }
    /^  .* MISSED / { missed++; expected++; lines++; if ($0 !~ pattern) refuse("missed target outside the pattern"); next }

    # Unit bench verdicts
    /^FAIL: ([0-9]+) (errors|failures|mismatches)( |$)/ || /^FAIL: stopped (after|at) [0-9]+ / ||
    /^FAIL after [0-9]+ cycles, [0-9]+ errors$/ {
      verdicts++; failed++; t = $0; sub(/^FAIL( after [0-9]+ cycles,|: stopped (after|at)|:) */, "", t); expected += counted(t); next
    }
    /^seed [0-9]+, [0-9]+ cycles, .*, [0-9]+ mismatches$/ {
      verdicts++; t = $0; sub(/.*, /, "", t); n = counted(t); if (n) { failed++; expected += n }; next
    }
    /^PASS( |:|$)/ { verdicts++; next }

    # Error lines
    /^ERROR further errors are counted but not printed/ { refuse("errors left unprinted"); next }
    $0 ~ errors {
      lines++
      if (tolower($0) ~ /time-?out|timed out|watchdog/) refuse("time-out")
      else if ($0 !~ pattern) refuse("error outside the pattern")
    }

    END {
      if (!reason && starts != ends) reason = starts " harness runs started and " ends " ended"
      if (!reason && !failed && !missed) reason = "no failing verdict"
      if (!reason && !lines) reason = "no error line"
      if (!reason && lines != expected) reason = "the verdicts count " expected " errors and the log prints " lines
      if (reason) { print "    not taken as the known failure: " reason; exit 1 }
    }
  ' "$log"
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
  entry=$(awk -F' [|] ' -v t="$t" '$1 == t { print; exit }' dv/known_failures.txt 2>/dev/null)
  pattern=$(echo "$entry" | awk -F' [|] ' '{ print $2 }')
  reason=$(echo "$entry" | awk -F' [|] ' '{ print $3 }')
  why=
  if [ "$rc" -eq 0 ]; then
    echo "PASS $t ($seconds s, CPU $cpu s)"
    [ -n "$entry" ] && echo "    $t passed, so its entry in dv/known_failures.txt can go"
    pass=$((pass + 1))
  elif [ -n "$entry" ] && why=$(expected_failure "$t" "$pattern" "$log"); then
    echo "KNOWN-FAIL $t ($seconds s, CPU $cpu s): $reason"
    tail -n 3 "$log" | sed 's/^/    /'
    known=$((known + 1))
  else
    if [ -n "$entry" ]; then
      echo "    $t is a known failure, but did not fail the way its entry says"
      [ -n "$why" ] && echo "$why"
    fi
    echo "FAIL $t ($seconds s, CPU $cpu s)"
    tail -n 30 "$log" | sed 's/^/    /'
    fail=$((fail + 1))
  fi
done
echo "known failures: $known"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
