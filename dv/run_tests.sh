#!/bin/sh
# Runs each make test target, prints its result and the summary line.
# Shared builds (the plane harness) are made once first; the tests then run
# side by side. A target listed in dv/known_failures.txt is reported but
# does not fail the run.
: "${JOBS:=2}"
: "${BUILD:=build}"
mkdir -p "$BUILD/logs"
export SEED BUILD
if [ -n "$PREBUILD" ]; then
  if ! $MAKE --no-print-directory $PREBUILD BUILD="$BUILD" >$BUILD/logs/prebuild.log 2>&1; then
    tail -n 30 $BUILD/logs/prebuild.log
    echo "0 passed, $# failed"
    exit 1
  fi
fi

for t in "$@"; do echo "$t"; done | xargs -P "$JOBS" -I{} sh -c \
  '$MAKE --no-print-directory {} SEED="$SEED" BUILD="$BUILD" >$BUILD/logs/{}.log 2>&1; echo $? >$BUILD/logs/{}.rc'

pass=0
fail=0
known=0
for t in "$@"; do
  log="$BUILD/logs/$t.log"
  rc=$(cat "$BUILD/logs/$t.rc" 2>/dev/null || echo 1)
  if [ "$rc" -eq 0 ]; then
    echo "PASS $t"
    pass=$((pass + 1))
  elif grep -q "^$t " dv/known_failures.txt 2>/dev/null; then
    echo "KNOWN-FAIL $t: $(grep "^$t " dv/known_failures.txt | cut -d' ' -f2-)"
    tail -n 3 "$log" | sed 's/^/    /'
    known=$((known + 1))
  else
    echo "FAIL $t"
    tail -n 30 "$log" | sed 's/^/    /'
    fail=$((fail + 1))
  fi
done
echo "known failures: $known"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
