#!/usr/bin/env bash
# Cells, macros and slack of OpenROAD flow runs, one line per design
#
# usage: syn/report.sh WORK_HOME VARIANT DESIGN...
#
# Any missing report, section or value fails the script, so a run that stopped early
# never shows as a result.
set -euo pipefail
work=$1 variant=$2
shift 2
status=0

fail() {
  echo "report: $*" >&2
  status=1
}

# value after KEY on the line "corner CORNER DELAY slack VALUE" of syn/timing.tcl
slack_of() {
  awk -v corner="$2" -v delay="$3" \
    '$1 == "corner" && $2 == corner && $3 == delay && $4 == "slack" {print $5; exit}' "$1"
}

printf '%-12s %9s %7s %14s %14s %s\n' design cells macros "setup WC (ps)" "hold BC (ps)" stage
for design in "$@"; do
  logs=$work/logs/asap7/$design/$variant
  reports=$work/reports/asap7/$design/$variant
  stat=$reports/synth_stat.txt
  timing=$logs/1_3_timing.log

  if [[ ! -f $stat ]]; then
    fail "$design: no $stat"
    continue
  fi
  # count, area and name on each line of the Yosys statistics
  cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$stat")
  macros=$(awk '$NF ~ /^fake(ram|regfile)/ && $1 ~ /^[0-9]+$/ {n += $1} END {print n + 0}' "$stat")
  if [[ -z $cells ]]; then
    fail "$design: no cell count in $stat"
    continue
  fi

  if [[ ! -f $timing ]]; then
    fail "$design: no $timing"
    continue
  fi
  setup=$(slack_of "$timing" WC max)
  hold=$(slack_of "$timing" BC min)
  if [[ -z $setup || -z $hold ]]; then
    fail "$design: no slow-corner setup or fast-corner hold slack in $timing"
    continue
  fi
  stage=synth

  # slack after layout, where make pnr has run
  if [[ -f $logs/6_report.json ]]; then
    stage=finish
    read -r setup hold < <(python3 - "$logs" <<'PY'
import glob, json, os, sys
data = {}
for path in sorted(glob.glob(os.path.join(sys.argv[1], "*.json"))):
    data.update(json.load(open(path)))
keys = ("finish__timing__setup__ws", "finish__timing__hold__ws")
print(" ".join(str(data.get(k, "missing")) for k in keys))
PY
    )
    if [[ $setup == missing || $hold == missing ]]; then
      fail "$design: no final slack in $logs/6_report.json"
      continue
    fi
  fi

  printf '%-12s %9s %7s %14s %14s %s\n' "$design" "$cells" "$macros" "$setup" "$hold" "$stage"
done
exit $status
