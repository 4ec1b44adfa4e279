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

# Each task runs from a copy of its .sby file with the limit set, and the
# outer timeout is a backstop
printf '%s\n' "$@" | xargs -P "$FORMAL_JOBS" -I{} sh -c '
  proof={}
  unit=${proof%%:*}
  task=${proof#*:}
  dir="$FORMAL_DIR/${unit}_$task"
  start=$(date +%s)
  sed "s/^timeout .*/timeout $FORMAL_TIMEOUT/" "dv/formal/$unit.sby" >"$dir.sby"
  timeout $((FORMAL_TIMEOUT + 60)) sby -f -d "$dir" "$dir.sby" "$task" >"$dir.log" 2>&1
  status=$(sed -n "s/.*DONE (\([A-Z]*\),.*/\1/p" "$dir.log" | tail -n 1)
  echo "${status:-ERROR} $(( $(date +%s) - start ))" >"$FORMAL_DIR/$proof.result"'

# One option of a task from the .sby file: the task's own line, else the shared one
option() {
  sed -n "/^\[$3\]/,/^\[/p" "$sby_file" | awk -v task="$2" -v key="$4" '
    $1 == task ":" && $2 == key { own = $3 " " $4; next }
    $1 == key { shared = $2 " " $3 }
    END { v = own != "" ? own : shared; sub(/ +$/, "", v); print v }'
}

pass=0
fail=0
printf '%-20s %-6s %-5s %-16s %-8s %7s\n' proof mode depth engine result seconds
for proof in "$@"; do
  unit=${proof%%:*}
  task=${proof#*:}
  read -r status seconds <"$FORMAL_DIR/$proof.result" 2>/dev/null || { status=ERROR; seconds="?"; }
  sby_file="$FORMAL_DIR/${unit}_$task.sby"
  mode=$(option "$unit" "$task" options mode | cut -d' ' -f1)
  depth=$(option "$unit" "$task" options depth | cut -d' ' -f1)
  engine=$(sed -n '/^\[engines\]/,/^\[/p' "$sby_file" | awk -v task="$task" '
    $1 == task ":" { $1 = ""; own = $0 }
    NF > 0 && $1 !~ /[:\[]/ && shared == "" { shared = $0 }
    END { v = own != "" ? own : shared; sub(/^ +/, "", v); gsub(/ +/, "-", v); print v }')
  printf '%-20s %-6s %-5s %-16s %-8s %7s\n' "$proof" "$mode" "${depth:--}" "$engine" "$status" "$seconds"
  if [ "$status" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    grep -h -e 'Assert failed' -e 'failed assertion' -e 'Unreached cover' -e 'ERROR' "$FORMAL_DIR/${unit}_$task.log" 2>/dev/null |
      sed 's/^SBY *[0-9:]* *//; s/^/    /' | sort -u | head -n 8
  fi
done
echo "$pass passed, $fail failed (mode prove is unbounded, bmc is bounded to the depth shown)"
[ "$fail" -eq 0 ]
