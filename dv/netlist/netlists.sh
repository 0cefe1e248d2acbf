#!/bin/sh
# usage: dv/netlist/netlists.sh [-b] [module]   (default lhn_top)
# Prints the netlists of one make synth run that make up a module, and fails if one is missing.
# With -b each line is a block of the netlist simulation: module, parent (- for the top) and
# netlist.
set -eu

blocks=0
if [ "${1:-}" = "-b" ]; then
  blocks=1
  shift
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
design=${1:-lhn_top}
work=${SYN_WORK:-$root/build/syn}
split=${SYN_SPLIT-lhn_top lhn_tracker}

# the same walk as syn/synth.sh
units_of() {
  sed -n 's/^ *\(lhn_[a-z0-9_]*\) u_[a-z0-9_]* ($/\1/p' "$root/rtl/$1.sv" | sort -u
}

# module, parent, netlist
found() {
  if [ ! -s "$3" ]; then
    echo "netlist $3 missing, run make synth first" >&2
    exit 1
  fi
  if [ $blocks = 1 ]; then
    echo "$1 $2 $3"
  else
    echo "$3"
  fi
}

walk() {
  case " $split " in
    *" $1 "*)
      found "$1" "$2" "$work/$design/$1_shell.v"
      for unit in $(units_of "$1"); do
        walk "$unit" "$1"
      done
      ;;
    *) found "$1" "$2" "$work/results/asap7/$1/base/1_2_yosys.v" ;;
  esac
}

walk "$design" -
