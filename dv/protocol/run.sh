#!/usr/bin/env bash
# usage: dv/protocol/run.sh [build-dir [run ...]]
#        dv/protocol/run.sh --report build-dir
set -u

# the report prints the results that earlier runs left, in the order below
report=0
if [ "${1:-}" = --report ]; then
  report=1
  shift
fi

out=${1:-build/protocol}
[ $# -gt 0 ] && shift
only=" $* "
here=$(cd "$(dirname "$0")" && pwd)
limit=${PROTOCOL_TIMEOUT:-300}
threads=${PROTOCOL_THREADS:-2}
jobs=${PROTOCOL_JOBS:-3}
mkdir -p "$out" || exit 1
command -v rumur > /dev/null || { echo "FAIL rumur not found"; exit 1; }
status=0

# check <name> <model> <expect> [CONST=value ...] [nolive]
# expect is "pass" or the text of the error that the run must report
check_one() {
  name=$1
  model=$2
  expect=$3
  shift 3
  [ "$only" = "  " ] || case $only in *" $name "*) ;; *) return ;; esac
  cp "$here/$model" "$out/$name.m"
  for arg in "$@"; do
    if [ "$arg" = nolive ]; then
      sed -i '/^-- progress/,$d' "$out/$name.m"
      continue
    fi
    key=${arg%%=*}
    value=${arg#*=}
    if ! grep -q "^  $key: " "$out/$name.m"; then
      echo "FAIL $name: no constant $key"
      status=1
      return
    fi
    sed -i "s/^  $key: .*;/  $key: $value;/" "$out/$name.m"
  done

  # a known-bad run uses one thread, so that the first error found is always the same
  run_threads=$threads
  [ "$expect" = pass ] || run_threads=1

  if ! rumur --threads "$run_threads" --deadlock-detection stuck \
      --counterexample-trace full "$out/$name.m" -o "$out/$name.c" > "$out/$name.gen.log" 2>&1 ||
     ! cc -O2 -mcx16 -pthread "$out/$name.c" -o "$out/$name" > "$out/$name.cc.log" 2>&1; then
    echo "FAIL $name: build (see $out/$name.gen.log, $out/$name.cc.log)"
    status=1
    return
  fi

  start=$(date +%s)
  # the limit is processor time per thread, so that runs beside the tests and mutants on a busy
  # machine are not cut short; the wall clock is bounded at three times the limit
  ( ulimit -t $((limit * run_threads)); timeout $((3 * limit)) "$out/$name" ) > "$out/$name.log" 2>&1
  rc=$?
  [ "$rc" -eq 137 ] || [ "$rc" -eq 152 ] && rc=124
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$out/$name.log" | tail -1)

  if [ "$rc" -eq 124 ]; then
    echo "FAIL $name: time-out after ${limit} s of processor time per thread"
    status=1
  elif [ "$expect" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$out/$name.log" && [ -n "$states" ]; then
      echo "PASS $name: ${states} states, ${seconds} s"
    elif [ "$rc" -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
      echo "FAIL $name: no state count in $out/$name.log"
      status=1
    else
      echo "FAIL $name: $(grep -A2 'trace for the error' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//') (${states} states, trace in $out/$name.log)"
      status=1
    fi
  else
    if [ "$rc" -ne 0 ] && grep -q "$expect" "$out/$name.log"; then
      echo "PASS $name: counterexample found as expected, ${states} states, ${seconds} s"
    else
      echo "FAIL $name: expected the error \"$expect\" (rc $rc)"
      status=1
    fi
  fi
}

# runs go in parallel, and their lines are printed in the order below
names=()
check() {
  [ "$only" = "  " ] || case $only in *" $1 "*) ;; *) return ;; esac
  names+=("$1")
  [ "$report" = 1 ] && return
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  { check_one "$@"; echo "$status" > "$out/$1.status"; } > "$out/$1.result" 2>&1 &
}

# adopted rules on one line, leave and join on their own, then two lines
check msg_line lhn_msg.m pass NADDR=1 LEAVE=false JOIN=false nolive
check msg_line_live lhn_msg.m pass NADDR=1 ERRORS=false SWEEP=false JOIN=false
check msg_two_lines lhn_msg.m pass REQ_LIMIT=3 ERRORS=false SWEEP=false JOIN=false nolive
check msg_leave_join lhn_msg.m pass NADDR=1 SWEEP=false nolive

# pointer-mode shortcut without awaited notices
check msg_shortcut_pointer lhn_msg.m pass NADDR=1 NPTR=3 AWAIT_NOTICES=false ERRORS=false JOIN=false nolive
check msg_shortcut_counted lhn_msg.m "a free line's directory entry is exact" \
  NADDR=1 AWAIT_NOTICES=false ERRORS=false SWEEP=false LEAVE=false nolive
check msg_shortcut_unknown lhn_msg.m "WritebackPull without data" \
  NADDR=1 NPTR=3 AWAIT_NOTICES=false SWEEP=false LEAVE=false nolive

# notice resolution by the active head
check msg_own_notice lhn_msg.m "read shared from a listed core" \
  NADDR=1 ABSORB_OWN_NOTICE=true RESOLVE_IN_COMPLETION=true SWEEP=false LEAVE=false nolive
check msg_owner_notice lhn_msg.m "SnpFwdUnique to a core without the data" \
  NADDR=1 ABSORB_OWNER_NOTICE=true ERRORS=false SWEEP=false LEAVE=false nolive
check msg_await_early lhn_msg.m "WritebackDone while the buffer holds the data" \
  NADDR=1 ANSWER_AWAITED_EARLY=true ERRORS=false SWEEP=false LEAVE=false nolive
check msg_await_every lhn_msg.m "deadlock" \
  NADDR=1 AWAIT_EVERY_PENDING=true ERRORS=false SWEEP=false LEAVE=false nolive

# line lock and full-ack count
check msg_release_early lhn_msg.m "counted broadcast reached an owner" \
  NADDR=1 HOLD_FOR_REPORT=false ERRORS=false SWEEP=false LEAVE=false nolive
check msg_full_count lhn_msg.m "snoop ack beyond the expected count" \
  NADDR=1 FULL_COUNT_AT_DISPATCH=true SWEEP=false nolive

# directory pipeline and line lock, cycle by cycle
check pipe_two_lines lhn_pipe.m pass nolive
check pipe_line_live lhn_pipe.m pass NLPS=1
check pipe_three_sets lhn_pipe.m pass NSET=3 NLPS=1

# lock search vector not corrected, full posted slot without the port rule
check pipe_no_correction lhn_pipe.m "chained behind a freed or reused entry" \
  NLPS=1 VECTOR_CORRECTION=false nolive
check pipe_no_port_rule lhn_pipe.m "posted write lost" NSET=3 NLPS=1 PORT_RULE=false nolive

wait
for name in "${names[@]}"; do
  if [ -f "$out/$name.status" ]; then
    cat "$out/$name.result"
  else
    echo "FAIL $name: no result"
  fi
  [ "$(cat "$out/$name.status" 2>/dev/null)" = 0 ] || status=1
done
[ "${#names[@]}" -gt 0 ] || { echo "FAIL no model run"; status=1; }
exit $status
