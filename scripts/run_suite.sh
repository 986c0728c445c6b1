#!/usr/bin/env bash
# Run the entries of one or more suite lists side by side and collect their PASS/FAIL lines
set -uo pipefail
suites=$1
logs=$2
slots=${SUITE_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
mkdir -p "$logs"

run_entry() {
  local suite=$1 name=$2 command=$3
  local log="$logs/$suite.$name.log" status
  bash -c "$command" > "$log" 2>&1
  status=$?
  {
    grep -E '^(PASS|FAIL) ' "$log" | sed "s|^|$name: |"
    if ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$log"; then
      echo "$name: FAIL $name.report: no summary line (exit $status)"
    elif [ $status -ne 0 ] && ! grep -q '^FAIL ' "$log"; then
      echo "$name: FAIL $name.exit: exit status $status without a failing test"
    fi
  } > "$logs/$suite.$name.part"
  echo "== $suite/$name: $(tail -n 1 "$log")"
}

entries=()
for suite in $suites; do
  : > "$logs/$suite.results"
  while IFS='|' read -r name command; do
    name=$(echo "$name" | xargs)
    [ -z "$name" ] && continue
    case "$name" in \#*) continue ;; esac
    entries+=("$suite|$name|$command")
  done < "dv/suites/$suite.txt"
done

# Entries start in list order, so the long top-level builds should come first
running=0
for entry in "${entries[@]}"; do
  IFS='|' read -r suite name command <<< "$entry"
  run_entry "$suite" "$name" "$command" &
  running=$((running + 1))
  if [ "$running" -ge "$slots" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

for entry in "${entries[@]}"; do
  IFS='|' read -r suite name command <<< "$entry"
  cat "$logs/$suite.$name.part" >> "$logs/$suite.results"
  rm -f "$logs/$suite.$name.part"
done
exit 0
