#!/bin/sh
# Runs each make test target, prints its result and the summary line.
# A target listed in dv/known_failures.txt is reported but does not fail the run.
pass=0
fail=0
known=0
failed=""
for t in "$@"; do
  log="build/logs/$t.log"
  mkdir -p build/logs
  if $MAKE --no-print-directory "$t" SEED="$SEED" >"$log" 2>&1; then
    echo "PASS $t"
    pass=$((pass + 1))
  elif grep -q "^$t " dv/known_failures.txt 2>/dev/null; then
    echo "KNOWN-FAIL $t (see dv/known_failures.txt)"
    tail -n 5 "$log" | sed 's/^/    /'
    known=$((known + 1))
  else
    echo "FAIL $t"
    tail -n 30 "$log" | sed 's/^/    /'
    fail=$((fail + 1))
    failed="$failed $t"
  fi
done
echo "known failures: $known"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
