#!/bin/sh
# usage: syn/synth.sh [module]   (default lhn_top)
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
design=${1:-lhn_top}
work=${SYN_WORK:-$root/build/syn}
export TMPDIR=/tmp

flow() {
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES=2 "$@"
}

# netlist of one synthesis run, by module and flow variant
netlist() {
  echo "$work/results/asap7/$1/$2/1_2_yosys.v"
}

mkdir -p "$work/$design"
log=$work/$design/source.txt
{
  git -C "$root" describe --always --dirty
  git -C "$root" status --short -- rtl
  cd "$root" && sha1sum $(sed -e 's/#.*//' rtl/lhn.f)
} > "$log"

# Each module named in SYN_SPLIT is synthesized as a shell with its units as
# black boxes, and every unit alone, because a flat run of the whole design
# needs more memory and time than a shared machine can give. The netlists are
# timed together. SYN_SPLIT= selects a flat run.
split=${SYN_SPLIT-lhn_top lhn_tracker}

# units of a module, the lhn_ modules that its own file instantiates without parameters
units_of() {
  sed -n 's/^ *\(lhn_[a-z0-9_]*\) u_[a-z0-9_]* ($/\1/p' "$root/rtl/$1.sv" | sort -u
}

# synthesizes a module and prints the netlists that make it up
build() (
  module=$1
  case " $split " in
    *" $module "*) ;;
    *)
      flow DESIGN_NAME="$module" "$(netlist "$module" base)" >&2
      netlist "$module" base
      return
      ;;
  esac

  units=$(units_of "$module")
  [ -n "$units" ]
  for unit in $units; do
    build "$unit"
  done

  # the flow reads the black box list from the environment only
  export SYNTH_BLACKBOXES="$units"
  flow DESIGN_NAME="$module" FLOW_VARIANT=shell "$(netlist "$module" shell)" >&2

  # The black boxes keep the units' local parameters as instance parameters,
  # which the timer's netlist reader does not take, so they are left out.
  shell=$work/$design/${module}_shell.v
  awk '/^  lhn_[a-z0-9_]+ #\($/ { print "  " $1; skip = 1; next }
    skip && /^  \) u_[a-z0-9_]+ \($/ { sub(/^  \) /, "  "); print; skip = 0; next }
    !skip { print }' "$(netlist "$module" shell)" > "$shell"
  if grep -q '#(' "$shell"; then
    echo "instance parameters left in $shell" >&2
    exit 1
  fi
  echo "$shell"
)

netlists=$(build "$design")

libs=$(flow --no-print-directory DESIGN_NAME="$design" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')

report=$work/$design/timing_wc.rpt
LHN_LIBS=$libs LHN_NETLISTS=$netlists LHN_TOP=$design LHN_SDC=$root/syn/constraints.sdc \
  sta -no_init -no_splash -threads 2 -exit "$root/syn/timing.tcl" > "$report"
cat "$report"

# setup and hold must both be met at the slow corner
grep -q "^RESULT TIMING" "$report"
! grep -q "^RESULT TIMING .*VIOLATED" "$report"
