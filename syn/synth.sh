#!/bin/sh
# usage: syn/synth.sh [module]   (default lhn_top)
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
design=${1:-lhn_top}
work=${SYN_WORK:-$root/build/syn}
flow="make -C $FLOW_HOME DESIGN_CONFIG=$root/syn/config.mk WORK_HOME=$work DESIGN_NAME=$design NUM_CORES=2"
export TMPDIR=/tmp

mkdir -p "$work/$design"
log=$work/$design/source.txt
{
  git -C "$root" describe --always --dirty
  git -C "$root" status --short -- rtl
  cd "$root" && sha1sum $(sed -e 's/#.*//' rtl/lhn.f)
} > "$log"

$flow synth

netlist=$work/results/asap7/$design/base/1_2_yosys.v
libs=$($flow --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')

report=$work/$design/timing_wc.rpt
LHN_LIBS=$libs LHN_NETLIST=$netlist LHN_TOP=$design LHN_SDC=$root/syn/constraints.sdc \
  sta -no_init -no_splash -threads 2 -exit "$root/syn/timing.tcl" > "$report"
cat "$report"

# setup and hold must both be met at the slow corner
grep -q "^RESULT TIMING" "$report"
! grep -q "^RESULT TIMING .*VIOLATED" "$report"
