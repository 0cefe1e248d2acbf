#!/usr/bin/env bash
# usage: dv/mutants/run.sh run table out-dir id
#        dv/mutants/run.sh report table out-dir
# run plants one row of the table alone in a copy of rtl/ and dv/ and runs the row's test.
# report prints one line per row and the count.
set -u
mode=$1
table=$2
out=$3
limit=${MUTANT_TIMEOUT:-1200}

[ -f "$table" ] || { echo "FAIL mutant table $table not found"; exit 1; }
rows=$(grep -v '^#' "$table" | awk -F'\t' 'NF')
[ -n "$rows" ] || { echo "FAIL mutant table $table has no rows"; exit 1; }
if printf '%s\n' "$rows" | awk -F'\t' 'NF < 6 || $1 == "" || $3 !~ /^[0-9]+$/' | grep -q .; then
  echo "FAIL mutant table $table has a malformed row"
  exit 1
fi

# one mutant: copy, plant, build, run
if [ "$mode" = run ]; then
  row=$(printf '%s\n' "$rows" | awk -F'\t' -v id="$4" '$1 == id')
  [ -n "$row" ] || { echo "FAIL mutant $4 not in $table"; exit 1; }
  # fields are split on a character that is not white space, so that an empty field is kept
  IFS=$'\037' read -r id file line old new test reason <<< "$(printf '%s' "$row" | tr '\t' '\037')"
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir/src"

  # the row's line is found by its old text, nearest to the recorded line, because edits
  # move lines; a text that is gone or ambiguous plants nothing
  located=$(dv/mutants/realign.sh --raw "$table" "$id")
  IFS=$'\t' read -r _ state _ _ found_line _ <<< "$located"
  if [ "$state" != same ] && [ "$state" != moved ]; then
    printf '%s\n' "$located" > "$dir/apply.log"
    echo "not applied" > "$dir/result"
    exit 0
  fi
  printf '%s\n' "$located" > "$dir/apply.log"
  cp -r Makefile rtl dv "$dir/src/"
  if ! NEW=$new awk -v n="$found_line" '
      FNR == n { sub(/[^ \t].*/, ""); $0 = $0 ENVIRON["NEW"]; found = 1 }
      { print } END { exit !found }' "$dir/src/$file" > "$dir/planted.sv"; then
    echo "not applied" > "$dir/result"
    exit 0
  fi
  mv "$dir/planted.sv" "$dir/src/$file"

  # each mutant runs one test once, so every build is compiled at -O0, with the runtime that
  # the calling make compiled, if it names one
  settings=(BUILD=build JOBS="${MUTANT_JOBS:-1}" SIM_OPT=-O0 SIM_OPT_BUILDS= ${RUNTIME:+RUNTIME="$RUNTIME"})
  if ! make -C "$dir/src" --no-print-directory simbuild T="$test" "${settings[@]}" \
      > "$dir/build.log" 2>&1; then
    echo "build error" > "$dir/result"
    exit 0
  fi
  timeout "$limit" make -C "$dir/src" --no-print-directory sim T="$test" "${settings[@]}" \
    TEST_TIMEOUT="$limit" > "$dir/run.log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ] || grep -q "^time-out after" "$dir/run.log"; then
    echo "time-out" > "$dir/result"
  elif grep -q "^RESULT $test PASS" "$dir/run.log"; then
    echo "survived" > "$dir/result"
  elif grep -q -e "^RESULT $test FAIL" -e "Assertion failed" -e "%Error" -e "%Fatal" "$dir/run.log"; then
    echo "killed" > "$dir/result"
  else
    echo "no verdict" > "$dir/result"
  fi
  exit 0
fi

[ "$mode" = report ] || { echo "usage: $0 run|report table out-dir [id]"; exit 2; }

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

    # where the row was planted, when its line has moved, or why it was not
    where = ""
    log_file = out "/" $1 "/apply.log"
    if ((getline located < log_file) > 0) {
      split(located, field, "\t")
      if (field[2] == "moved") where = " (planted at line " field[5] ")"
      else if (field[2] != "same") where = " (" field[2] ": " field[6] ")"
    }
    close(log_file)
    printf "%-8s %-20s %-26s %s:%s%s\n", $1, result, $6, $2, $3, where
  }
  END {
    printf "mutants: %d killed, %d survived, %d proved equivalent, %d waived, %d build error, %d not applied, %d time-out, %d no verdict\n",
      count["killed"], count["survived"], count["survived, proved"], count["survived, waived"], count["build error"],
      count["not applied"], count["time-out"], count["no verdict"]
    if (waived > 2) print "FAIL more than two mutants waived"
    exit (waived > 2 || count["killed"] != NR - count["survived, waived"] - count["survived, proved"])
  }'
