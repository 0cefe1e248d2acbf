#!/usr/bin/env bash
# usage: dv/mutants/run.sh table out-dir
# plants each row of the table alone in a copy of rtl/ and dv/ and runs the row's test
set -u
table=$1
out=$2
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-1200}
export out limit

[ -f "$table" ] || { echo "FAIL mutant table $table not found"; exit 1; }
rows=$(grep -v '^#' "$table" | awk -F'\t' 'NF')
[ -n "$rows" ] || { echo "FAIL mutant table $table has no rows"; exit 1; }
if printf '%s\n' "$rows" | awk -F'\t' 'NF < 6 || $1 == "" || $3 !~ /^[0-9]+$/' | grep -q .; then
  echo "FAIL mutant table $table has a malformed row"
  exit 1
fi
rm -rf "$out"
mkdir -p "$out"

# one mutant: copy, plant, build, run
printf '%s\n' "$rows" | tr '\t' '\037' | xargs -P "$jobs" -d '\n' -I{} sh -c '
  IFS=$(printf "\037") read -r id file line old new test reason << EOF
$1
EOF
  dir=$out/$id
  mkdir -p "$dir/src"
  cp -r Makefile rtl dv "$dir/src/"
  if ! OLD=$old NEW=$new awk -v n="$line" "
      FNR == n { text = \$0; sub(/^ */, \"\", text); if (text != ENVIRON[\"OLD\"]) exit 1
                 sub(/[^ ].*/, \"\"); \$0 = \$0 ENVIRON[\"NEW\"]; found = 1 }
      { print } END { exit !found }" "$dir/src/$file" > "$dir/planted.sv"; then
    echo "not applied" > "$dir/result"
    exit 0
  fi
  mv "$dir/planted.sv" "$dir/src/$file"
  if ! make -C "$dir/src" --no-print-directory simbuild T="$test" BUILD=build JOBS=1 \
      > "$dir/build.log" 2>&1; then
    echo "build error" > "$dir/result"
    exit 0
  fi
  timeout "$limit" make -C "$dir/src" --no-print-directory sim T="$test" BUILD=build \
    > "$dir/run.log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "time-out" > "$dir/result"
  elif grep -q "^RESULT $test PASS" "$dir/run.log"; then
    echo "survived" > "$dir/result"
  elif grep -q -e "^RESULT $test FAIL" -e "Assertion failed" -e "%Error" -e "%Fatal" "$dir/run.log"; then
    echo "killed" > "$dir/result"
  else
    echo "no verdict" > "$dir/result"
  fi' _ {}

# one line per mutant, then the count
printf '%s\n' "$rows" | awk -F'\t' -v out="$out" '
  {
    file = out "/" $1 "/result"
    result = "no verdict"
    if ((getline result < file) <= 0) result = "no verdict"
    close(file)
    if (result == "survived" && $7 ~ /^equivalent: proved by /) result = "survived, proved"
    else if (result == "survived" && $7 != "") { result = "survived, waived"; waived++ }
    count[result]++
    printf "%-8s %-20s %-26s %s:%s\n", $1, result, $6, $2, $3
  }
  END {
    printf "mutants: %d killed, %d survived, %d proved equivalent, %d waived, %d build error, %d not applied, %d time-out, %d no verdict\n",
      count["killed"], count["survived"], count["survived, proved"], count["survived, waived"], count["build error"],
      count["not applied"], count["time-out"], count["no verdict"]
    if (waived > 2) print "FAIL more than two mutants waived"
    exit (waived > 2 || count["killed"] != NR - count["survived, waived"] - count["survived, proved"])
  }'
