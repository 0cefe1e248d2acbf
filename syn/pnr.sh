#!/bin/sh
# usage: syn/pnr.sh unit
# PNR_DEFINES adds Verilog defines to LHN_ASAP7. PNR_TARGET stops the flow at an earlier step
# (synth for a cell count).
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
unit=$1
work=${PNR_WORK:-$root/build/pnr}
defines="-DLHN_ASAP7 ${PNR_DEFINES:-}"
export TMPDIR=/tmp

# Units past 40,000 cells are laid out at reduced sizes, set through their own size parameters
# at the top of the layout only. The flow keeps them apart from full-size runs.
params=""
case $unit in
  lhn_trk_lock) params="Trackers 24 Completions 8" ;;
esac
variant=base
if [ -n "$params" ]; then
  variant=reduced
fi

mkdir -p "$work/$unit"
{
  echo "revision $(git -C "$root" describe --always --dirty)"
  echo "defines $defines"
  echo "params $params"
  git -C "$root" status --short -- rtl syn
} > "$work/$unit/source.txt"

make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
  DESIGN_NAME="$unit" FLOW_VARIANT="$variant" VERILOG_DEFINES="$defines" \
  VERILOG_TOP_PARAMS="$params" NUM_CORES="${PNR_CORES:-4}" "${PNR_TARGET:-finish}"
