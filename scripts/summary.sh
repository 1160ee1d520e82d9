#!/usr/bin/env bash
set -euo pipefail

results=$1
shift
known_list=dv/known_failures.txt

# a listed name covers a run of that exact name, or every seed of a unit
known_reason() {
  local name=$1 unit=${1%%.*}
  [ -f "$known_list" ] || return 1
  awk -v name="$name" -v unit="$unit" '
    /^[[:space:]]*(#|$)/ { next }
    $1 == name || $1 == unit { $1 = ""; sub(/^ +/, ""); print; found = 1; exit }
    END { exit !found }' "$known_list"
}

passed=0
failed=0
unexpected=0
for name in "$@"; do
  file=$results/$name.result
  if [ -f "$file" ]; then
    line=$(head -n 1 "$file")
  else
    line="FAIL missing no result was written"
  fi
  if [ "${line%% *}" = PASS ]; then
    passed=$((passed + 1))
    if reason=$(known_reason "$name"); then
      printf '%-12s pass, listed as a known failure (%s)\n' "$name" "$reason"
    else
      printf '%-12s pass\n' "$name"
    fi
  else
    failed=$((failed + 1))
    if reason=$(known_reason "$name"); then
      printf '%-12s known failure: %s (%s)\n' "$name" "${line#FAIL }" "$reason"
    else
      unexpected=$((unexpected + 1))
      printf '%-12s FAIL: %s\n' "$name" "${line#FAIL }"
    fi
  fi
done

if [ "$failed" -gt "$unexpected" ]; then
  echo "$((failed - unexpected)) of the failures are known"
fi
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
