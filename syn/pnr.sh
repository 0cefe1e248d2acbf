#!/bin/sh
# usage: syn/pnr.sh unit
# PNR_DEFINES adds Verilog defines to LHN_ASAP7, for a layout at reduced sizes.
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
unit=$1
work=${PNR_WORK:-$root/build/pnr}
defines="-DLHN_ASAP7 ${PNR_DEFINES:-}"
export TMPDIR=/tmp

mkdir -p "$work/$unit"
{
  echo "revision $(git -C "$root" describe --always --dirty)"
  echo "defines $defines"
  git -C "$root" status --short -- rtl syn
} > "$work/$unit/source.txt"

make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
  DESIGN_NAME="$unit" VERILOG_DEFINES="$defines" NUM_CORES="${PNR_CORES:-4}" finish
