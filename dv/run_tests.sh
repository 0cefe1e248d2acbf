#!/usr/bin/env bash
# runs every test given on JOBS cores and prints the closing count; tests named in
# dv/tests/known_failures.txt are run and reported but do not fail the run
set -u
build=$1
shift
jobs=${JOBS:-$(nproc)}
known_file=dv/tests/known_failures.txt
export build jobs
mkdir -p "$build/status"
rm -f "$build"/status/build_*.status
for t in "$@"; do rm -f "$build/$t.status"; done

# every build first, the most shared first, so that the tests of a shared build never
# hold a run slot while it compiles
make -s --no-print-directory builds > "$build/builds.txt" || exit 1
printf '%s\n' "$@" | awk 'NR == FNR { dir[$1] = $2; next }
  { n[dir[$1]]++; if (!(dir[$1] in first)) first[dir[$1]] = $1 }
  END { for (d in n) print n[d], first[d], d }' "$build/builds.txt" - |
  sort -rn | awk '{ print $2, $3 }' > "$build/build_order.txt"

# the shared build takes every job, the small unit builds two each
shared=$(awk 'NR == 1 { print $2 }' "$build/build_order.txt")
export shared
xargs -P "$jobs" -L 1 sh -c '
  [ "$1" = "$shared" ] && build_jobs=$jobs || build_jobs=2
  make --no-print-directory simbuild T=$0 BUILD="$build" JOBS=$build_jobs > "$build/status/build_$1.log" 2>&1
  echo $? > "$build/status/build_$1.status"' < "$build/build_order.txt"

# then every test, skipping those whose build failed
printf '%s\n' "$@" | awk 'NR == FNR { dir[$1] = $2; next } { print $1, dir[$1] }' \
  "$build/builds.txt" - | xargs -P "$jobs" -L 1 sh -c '
  if [ "$(cat "$build/status/build_$1.status" 2> /dev/null)" != 0 ]; then
    { tail -5 "$build/status/build_$1.log" 2> /dev/null; echo "RESULT $0 FAIL build"; } > "$build/$0.log"
    echo 1 > "$build/$0.status"
    exit 0
  fi
  make --no-print-directory sim T=$0 BUILD="$build" > "$build/$0.log" 2>&1
  echo $? > "$build/$0.status"'

passed=0
failed=0
known=0
failures=()
for t in "$@"; do
  reason=""
  if [ -f "$known_file" ]; then
    reason=$(awk -v t="$t" '$1 == t { $1 = ""; sub(/^ /, ""); print; exit }' "$known_file")
  fi
  status=$(cat "$build/$t.status" 2> /dev/null || echo 1)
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
