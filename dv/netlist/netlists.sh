#!/bin/sh
# usage: dv/netlist/netlists.sh [module]   (default lhn_top)
# Prints the netlists of one make synth run that make up a module, and fails if one is missing.
set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
design=${1:-lhn_top}
work=${SYN_WORK:-$root/build/syn}
split=${SYN_SPLIT-lhn_top lhn_tracker}

# the same walk as syn/synth.sh
units_of() {
  sed -n 's/^ *\(lhn_[a-z0-9_]*\) u_[a-z0-9_]* ($/\1/p' "$root/rtl/$1.sv" | sort -u
}

found() {
  if [ ! -s "$1" ]; then
    echo "netlist $1 missing, run make synth first" >&2
    exit 1
  fi
  echo "$1"
}

walk() {
  case " $split " in
    *" $1 "*)
      found "$work/$design/$1_shell.v"
      for unit in $(units_of "$1"); do
        walk "$unit"
      done
      ;;
    *) found "$work/results/asap7/$1/base/1_2_yosys.v" ;;
  esac
}

walk "$design"
