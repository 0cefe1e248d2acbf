#!/usr/bin/env bash
# runs every test given, up to PARALLEL at a time, and prints the closing count;
# tests named in dv/tests/known_failures.txt are run and reported but do not fail the run
set -u
build=$1
shift
mkdir -p "$build"
parallel=${PARALLEL:-1}
known_file=dv/tests/known_failures.txt

printf '%s\n' "$@" | xargs -P "$parallel" -I{} sh -c \
  'make --no-print-directory sim T={} BUILD="$1" > "$1/{}.log" 2>&1; echo $? > "$1/{}.status"' _ "$build"

passed=0
failed=0
known=0
failures=()
for t in "$@"; do
  reason=""
  if [ -f "$known_file" ]; then
    reason=$(awk -v t="$t" '$1 == t { $1 = ""; sub(/^ /, ""); print; exit }' "$known_file")
  fi
  status=$(cat "$build/$t.status" 2>/dev/null || echo 1)
  if [ "$status" = 0 ]; then
    passed=$((passed + 1))
    echo "PASS $t"
    [ -n "$reason" ] && echo "  listed as a known failure but passed: $t"
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN FAILURE $t ($reason)"
  else
    failed=$((failed + 1))
    failures+=("$t")
    echo "FAIL $t"
    tail -5 "$build/$t.log"
  fi
done
for t in "${failures[@]}"; do
  echo "failed: $t"
done
echo "known failures run: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
