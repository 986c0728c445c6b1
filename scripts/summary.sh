#!/usr/bin/env bash
# Sum suite results; failures named in the known-issues list do not fail the run
set -uo pipefail
logs=$1
known=dv/known_failures.txt
cat "$logs"/*.results > "$logs/all.results" 2>/dev/null || true
passed=$(grep -c ': PASS ' "$logs/all.results" || true)
failed=0
known_count=0
while read -r line; do
  test=$(echo "$line" | sed -E 's/^([^:]*): FAIL ([^: ]*).*/\1\/\2/')
  if grep -qxF "$test" <(sed -E 's/[[:space:]]*#.*//' "$known" | sed '/^$/d'); then
    echo "known failing: $line"
    known_count=$((known_count + 1))
  else
    echo "FAILED: $line"
    failed=$((failed + 1))
  fi
done < <(grep ': FAIL ' "$logs/all.results" || true)
echo "known failing tests (listed in the README's known issues): $known_count"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
