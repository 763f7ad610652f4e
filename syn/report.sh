#!/usr/bin/env bash
# Cells, macros, slack and worst path of OpenROAD flow runs, one row per design
#
# usage: syn/report.sh [--rst] WORK_HOME VARIANT DESIGN...
#
# A missing log, section or value fails the script, so a run that stopped early never
# shows as a result. With --rst the rows are printed as the body of the results table
# of doc/timing.rst.
set -euo pipefail

rst=0
if [[ ${1:-} == --rst ]]; then
  rst=1
  shift
fi
if [[ $# -lt 3 ]]; then
  echo "usage: syn/report.sh [--rst] WORK_HOME VARIANT DESIGN..." >&2
  exit 2
fi
work=$1 variant=$2
shift 2
status=0

fail() {
  echo "report: $*" >&2
  status=1
}

# "corner CORNER DELAY slack VALUE", printed by syn/timing.tcl
slack_of() {
  awk -v corner="$2" -v delay="$3" \
    '$1 == "corner" && $2 == corner && $3 == delay && $4 == "slack" {print $5; exit}' "$1"
}

# count in the Total line of report_cell_usage, and its Macro line if there is one
cells_of() {
  awk '/^Cell type report:/ {seen = 1} seen && $1 == "Total" {print $2; exit}' "$1"
}
macros_of() {
  awk '/^Cell type report:/ {seen = 1} seen && $1 == "Macro" {print $2; exit}
       seen && $1 == "Total" {print 0; exit}' "$1"
}

# The first full path report in the log is the worst setup path at the slow corner.
# Register names lose the cell type that Yosys appends to them.
path_of() {
  awk '$1 == "Startpoint:" && !start {start = $2}
       $1 == "Endpoint:" && !end {end = $2}
       start && end {
         gsub(/\$_[A-Za-z0-9_]*/, "", start)
         gsub(/\$_[A-Za-z0-9_]*/, "", end)
         print start " to " end
         exit
       }' "$1"
}

group() {
  sed ':a;s/\B[0-9]\{3\}\>/,&/;ta' <<<"$1"
}

round() {
  awk -v v="$1" 'BEGIN {printf "%+d", (v < 0) ? v - 0.5 : v + 0.5}'
}

if [[ $rst -eq 0 ]]; then
  printf '%-20s %9s %6s %10s %10s %-5s %-22s %s\n' design cells macros "setup WC" "hold BC" hier target "worst setup path"
fi

for design in "$@"; do
  logs=$work/logs/asap7/$design/$variant
  synth_log=$logs/1_2_yosys.log
  timing=$logs/1_3_timing.log
  target="make synth-$design"
  [[ $variant == r16 ]] && target="make pnr-$design"

  if [[ ! -f $synth_log || ! -f $timing ]]; then
    fail "$design: no synthesis or timing log under $logs"
    continue
  fi
  cells=$(cells_of "$timing")
  macros=$(macros_of "$timing")
  setup=$(slack_of "$timing" WC max)
  hold=$(slack_of "$timing" BC min)
  path=$(path_of "$timing")
  if [[ -z $cells || -z $macros ]]; then
    fail "$design: no cell usage report in $timing"
    continue
  fi
  if [[ -z $setup || -z $hold ]]; then
    fail "$design: no slow-corner setup or fast-corner hold slack in $timing"
    continue
  fi
  if [[ -z $path ]]; then
    fail "$design: no worst-path report in $timing"
    continue
  fi
  hier=flat
  grep -q 'Executing KEEP_HIERARCHY pass' "$synth_log" && hier=kept

  # slack after layout, where make pnr has run
  if [[ -f $logs/6_report.json ]]; then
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

  setup=$(round "$setup")
  hold=$(round "$hold")
  if [[ $rst -eq 1 ]]; then
    printf '   * - ``%s``\n     - %s\n     - %s\n     - %s\n     - %s\n     - %s\n     - ``%s``\n     - ``%s``\n' \
      "$design" "$(group "$cells")" "$macros" "$setup" "$hold" "$hier" "$path" "$target"
  else
    printf '%-20s %9s %6s %10s %10s %-5s %-22s %s\n' "$design" "$cells" "$macros" "$setup" "$hold" \
      "$hier" "$target" "$path"
  fi
done
exit $status
