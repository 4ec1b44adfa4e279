#!/bin/sh
# Runs the proofs named UNIT:TASK side by side and prints one line each.
# A proof passes only when SymbiYosys ends it with PASS; a failure, an
# undecided result, an error or the time limit fails the run.
: "${FORMAL_DIR:=build/formal}"
: "${FORMAL_JOBS:=3}"
: "${FORMAL_TIMEOUT:=600}"
export FORMAL_DIR FORMAL_TIMEOUT
mkdir -p "$FORMAL_DIR"

for proof in "$@"; do rm -f "$FORMAL_DIR/$proof.result"; done

# The sby timeout ends a task at the limit; the outer one is a backstop
printf '%s\n' "$@" | xargs -P "$FORMAL_JOBS" -I{} sh -c '
  proof={}
  unit=${proof%%:*}
  task=${proof#*:}
  dir="$FORMAL_DIR/${unit}_$task"
  start=$(date +%s)
  timeout $((FORMAL_TIMEOUT + 60)) sby -f -d "$dir" "dv/formal/$unit.sby" "$task" >"$dir.log" 2>&1
  status=$(sed -n "s/.*DONE (\([A-Z]*\),.*/\1/p" "$dir.log" | tail -n 1)
  echo "${status:-ERROR} $(( $(date +%s) - start ))" >"$FORMAL_DIR/$proof.result"'

pass=0
fail=0
printf '%-22s %-8s %-10s %7s\n' proof engine result seconds
for proof in "$@"; do
  unit=${proof%%:*}
  task=${proof#*:}
  read -r status seconds <"$FORMAL_DIR/$proof.result" 2>/dev/null || { status=ERROR; seconds="?"; }
  engine=$(sed -n '/^\[engines\]/,/^\[/p' "dv/formal/$unit.sby" |
    sed -n "s/^\($task: \)\{0,1\}\(smtbmc\|abc\)\( .*\)\{0,1\}$/\2\3/p" | head -n 1)
  printf '%-22s %-8s %-10s %7s\n' "$proof" "$(echo "$engine" | cut -d' ' -f1-2 | tr ' ' '-')" "$status" "$seconds"
  if [ "$status" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    grep -h -e 'Assert failed' -e 'failed assertion' -e 'Unreached cover' -e 'ERROR' "$FORMAL_DIR/${unit}_$task.log" 2>/dev/null |
      sed 's/^/    /' | head -n 8
  fi
done
echo "$pass proved, $fail not proved"
[ "$fail" -eq 0 ]
