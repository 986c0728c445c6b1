#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test; a surviving mutant fails
set -uo pipefail
table=$1
out=$2
units=${3:-all}
mkdir -p "$out"
killed=0
survived=0
broken=0

while IFS=$'\t' read -r id unit kind file line test old new; do
  case "$id" in \#*|"") continue ;; esac
  if [ "$units" != all ] && ! grep -qw "$unit" <<<"$units"; then continue; fi
  copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id: line gone ($file:$line)"
    broken=$((broken + 1))
    continue
  fi
  MUT_NEW="$new" MUT_LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["MUT_LINE"]) - 1
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["MUT_NEW"]
open(path, "w").write("\n".join(lines))
PY
  command=$(grep -E "^$test *\|" dv/suites/unit.txt dv/suites/top.txt | head -1 | cut -d'|' -f2-)
  (cd "$copy" && timeout 1200 bash -c "$command") > "$copy/test.log" 2>&1
  status=$?
  if grep -qiE "%Error|error:|Error-" "$copy/test.log" && ! grep -qE '^(PASS|FAIL) ' "$copy/test.log"; then
    echo "$id: does not build"
    broken=$((broken + 1))
  elif [ $status -eq 124 ]; then
    echo "$id: SURVIVED (wall-clock time-out is no kill)"
    survived=$((survived + 1))
  elif grep -q '^FAIL ' "$copy/test.log" || [ $status -ne 0 ]; then
    echo "$id: killed by $test"
    killed=$((killed + 1))
  else
    echo "$id: SURVIVED $test"
    survived=$((survived + 1))
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken not built"
[ "$survived" -eq 0 ]
