#!/usr/bin/env bash
# usage: dv/run_tests.sh build-dir test...
# counts the results that the test runs left beside each build. Tests named in
# dv/tests/known_failures.txt are run and reported but do not fail the run, unless they left no
# result or log, for example because their build failed.
set -u
build=$1
shift
known_file=dv/tests/known_failures.txt

mkdir -p "$build" && make -s --no-print-directory builds BUILD="$build" > "$build/builds.txt" || exit 1

passed=0
failed=0
known=0
failures=()
for t in "$@"; do
  dir=$build/sim/$(awk -v t="$t" '$1 == t { print $2; exit }' "$build/builds.txt")
  reason=""
  if [ -f "$known_file" ]; then
    reason=$(awk -v t="$t" '$1 == t { $1 = ""; sub(/^ /, ""); print; exit }' "$known_file")
  fi
  status=$(cat "$dir/$t.status" 2> /dev/null || echo none)
  if [ "$status" = 0 ]; then
    passed=$((passed + 1))
    echo "PASS $t"
    [ -n "$reason" ] && echo "  listed as a known failure but passed: $t"
  elif [ -n "$reason" ] && [ "$status" = 1 ] && [ -s "$dir/$t.log" ]; then
    known=$((known + 1))
    echo "KNOWN FAILURE $t ($reason)"
  else
    failed=$((failed + 1))
    failures+=("$t")
    echo "FAIL $t"
    if [ -f "$dir/$t.status" ]; then
      tail -5 "$dir/$t.log"
    elif [ -x "$dir/sim" ]; then
      echo "RESULT $t FAIL no result"
    else
      tail -5 "$dir/build.log" 2> /dev/null
      echo "RESULT $t FAIL build"
    fi
  fi
done
# a listed name that is no test would hide nothing, but says the list is stale
if [ -f "$known_file" ]; then
  for t in $(awk '!/^#/ && NF { print $1 }' "$known_file"); do
    case " $* " in
      *" $t "*) ;;
      *)
        failed=$((failed + 1))
        failures+=("$t")
        echo "FAIL $t is listed as a known failure but is no test"
        ;;
    esac
  done
fi
for t in "${failures[@]}"; do
  echo "failed: $t"
done
echo "known failures run: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ $# -gt 0 ]
