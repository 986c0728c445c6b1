#!/usr/bin/env bash
# Run one suite list and collect PASS/FAIL lines; a command that reports nothing fails
set -uo pipefail
suite=$1
logs=$2
list="dv/suites/$suite.txt"
mkdir -p "$logs"
: > "$logs/$suite.results"

while IFS='|' read -r name command; do
  name=$(echo "$name" | xargs)
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  log="$logs/$suite.$name.log"
  echo "== $suite/$name"
  bash -c "$command" > "$log" 2>&1
  status=$?
  grep -E '^(PASS|FAIL) ' "$log" | sed "s|^|$name: |" >> "$logs/$suite.results"
  if ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$log"; then
    echo "$name: FAIL $name.report: no summary line (exit $status)" >> "$logs/$suite.results"
  elif [ $status -ne 0 ] && ! grep -q '^FAIL ' "$log"; then
    echo "$name: FAIL $name.exit: exit status $status without a failing test" >> "$logs/$suite.results"
  fi
  tail -n 1 "$log"
done < "$list"
exit 0
