#!/usr/bin/env bash
# Sum suite results; failures named in the known-issues list do not fail the run
set -uo pipefail
logs=$1
known=dv/known_failures.txt
if [ ! -f "$known" ]; then
  echo "FAILED: $known is missing"
  exit 1
fi
cat "$logs"/*.results > "$logs/all.results" 2>/dev/null || true
listed=$(sed -E 's/[[:space:]]*#.*//' "$known" | sed '/^$/d')
passed=$(grep -c ': PASS ' "$logs/all.results" || true)
failed=0
known_count=0
while read -r line; do
  test=$(echo "$line" | sed -E 's/^([^:]*): FAIL ([^: ]*).*/\1\/\2/')
  if grep -qxF "$test" <<< "$listed"; then
    echo "known failing: $line"
    known_count=$((known_count + 1))
  else
    echo "FAILED: $line"
    failed=$((failed + 1))
  fi
done < <(grep ': FAIL ' "$logs/all.results" || true)

# Listed suite tests of the suites that ran must still fail, so the list cannot go stale. The
# mutants/ and formal/ lines belong to other runs.
ran=()
for log in "$logs"/*.*.log; do
  [ -e "$log" ] || continue
  name=$(basename "$log" .log)
  ran+=("${name#*.}")
done
stale=0
while read -r entry; do
  suite=${entry%%/*}
  test=${entry#*/}
  case "$suite" in mutants | formal) continue ;; esac
  printf '%s\n' "${ran[@]}" | grep -qxF "$suite" || continue
  if grep -qE "^$suite: PASS $test( |$)" "$logs/all.results"; then
    echo "FAILED: $entry passes but is listed in $known; remove its line"
    stale=$((stale + 1))
  elif ! grep -qE "^$suite: FAIL $test(:| |$)" "$logs/all.results"; then
    echo "FAILED: $entry is listed in $known but reported nothing in this run"
    stale=$((stale + 1))
  fi
done < <(grep '/' <<< "$listed" || true)

echo "known failing tests (listed in the README's known issues): $known_count"
echo "$passed passed, $failed failed, $stale listed in $known without failing"
[ "$failed" -eq 0 ] && [ "$stale" -eq 0 ]
