#!/usr/bin/env bash
# Cells, macros, slack and worst path of OpenROAD flow runs, one row per design
#
# usage: syn/report.sh [--rst] [--top DESIGN] WORK_HOME VARIANT DESIGN...
#        syn/report.sh [--rst] --pnr WORK_HOME VARIANT UNIT...
#        syn/report.sh [--rst] --cells WORK_HOME VARIANT BLOCK...
#
# A missing log, section or value fails the script, so a run that stopped early never
# shows as a result. With --rst the rows are printed as the body of the results table
# of doc/timing.rst. The --top design is the top level with its units as black boxes,
# whose log must also give the slack between units and at their reset pins.
set -euo pipefail

# Layouts of make pnr: one line per unit from the final report, the route metrics and
# the slack lines that syn/layout.tcl adds to the final log. Cells are the standard
# cells of the finished layout, hold buffers and tap cells included, and without fill.
pnr_report() {
  local rst=$1 work=$2 variant=$3 status=0
  shift 3
  if [[ $rst -eq 0 ]]; then
    printf '%-22s %7s %6s %9s %5s %8s %8s %8s %8s %5s %8s %s\n' unit cells macros "area um2" util \
      "setup WC" "hold WC" "setup BC" "hold BC" drc unrouted target
  fi
  for unit in "$@"; do
    local logs=$work/logs/asap7/$unit/$variant
    local line
    # A final report older than the synthesis log is left from an earlier run.
    if [[ -f $logs/6_report.json && $logs/1_2_yosys.log -nt $logs/6_report.json ]]; then
      echo "report: $unit: the final report under $logs is older than its synthesis" >&2
      status=1
      continue
    fi
    if ! line=$(python3 - "$logs" <<'PY'
import json, re, sys
logs = sys.argv[1]
try:
    final = json.load(open(f"{logs}/6_report.json"))
    route = json.load(open(f"{logs}/5_2_route.json"))
    text = open(f"{logs}/6_report.log").read()
except (OSError, ValueError) as error:
    sys.exit(f"unreadable report: {error}")
slack = dict(re.findall(r"^rvr corner (\w+ \w+) slack (\S+)$", text, re.M))
unrouted = re.findall(r"^rvr unrouted nets (\d+)$", text, re.M)
row = [final.get("finish__design__instance__count__stdcell"),
       final.get("finish__design__instance__count__macros"),
       final.get("finish__design__instance__area"),
       final.get("finish__design__instance__utilization")]
row += [slack.get(k) for k in ("WC max", "WC min", "BC max", "BC min")]
row += [route.get("detailedroute__route__drc_errors"), unrouted[0] if unrouted else None]
names = ("cells", "macros", "area", "utilization", "WC setup", "WC hold", "BC setup", "BC hold",
         "DRC count", "unrouted nets")
missing = [n for n, v in zip(names, row) if v is None]
if missing:
    sys.exit("missing " + ", ".join(missing))
try:
    c, m, d, n = (int(row[i]) for i in (0, 1, 8, 9))
    a, u = float(row[2]), float(row[3])
    s = [f"{float(v):+.0f}" for v in row[4:8]]
except ValueError as error:
    sys.exit(f"unparsed value: {error}")
clean = d == 0 and n == 0 and all(float(v) >= 0 for v in row[4:8])
print(f"{c} {m} {a:.0f} {100 * u:.0f}% {' '.join(s)} {d} {n} {'clean' if clean else 'dirty'}")
PY
    ); then
      echo "report: $unit: layout reports incomplete under $logs" >&2
      status=1
      continue
    fi
    read -r cells macros area util swc hwc sbc hbc drc unrouted verdict <<<"$line"
    # A layout counts only with every net routed, no DRC violation and no negative slack.
    if [[ $verdict != clean ]]; then
      echo "report: $unit: not clean (negative slack, DRC violations or unrouted nets)" >&2
      status=1
    fi
    if [[ $rst -eq 1 ]]; then
      printf '   * - ``%s``\n' "$unit"
      for value in "$cells" "$macros" "$area" "$util" "$swc" "$hwc" "$sbc" "$hbc" "$drc" \
        "$unrouted"; do
        printf '     - %s\n' "$(group "$value")"
      done
      printf '     - ``make pnr-%s``\n' "$unit"
    else
      printf '%-22s %7s %6s %9s %5s %8s %8s %8s %8s %5s %8s %s\n' "$unit" "$cells" "$macros" "$area" \
        "$util" "$swc" "$hwc" "$sbc" "$hbc" "$drc" "$unrouted" "make pnr-$unit"
    fi
  done
  return $status
}

# Cells after synthesis alone (make pnr-synth-<block>), from the Yosys statistics of
# the flat netlist. Cells are standard cells, without the macros and without the
# black-box instances that a glue run keeps in place of its parts.
cells_report() {
  local rst=$1 work=$2 variant=$3 status=0
  shift 3
  if [[ $rst -eq 0 ]]; then
    printf '%-22s %7s %6s %6s %s\n' block cells macros boxes target
  fi
  for block in "$@"; do
    local stat=$work/reports/asap7/$block/$variant/synth_stat.txt
    local start=$work/logs/asap7/$block/$variant/1_1_yosys_canonicalize.log
    local line
    if [[ ! -f $stat || ! -f $start ]]; then
      echo "report: $block: no synthesis statistics under $work/reports/asap7/$block/$variant" >&2
      status=1
      continue
    fi
    # Statistics older than the start of synthesis are left from an earlier run.
    if [[ $start -nt $stat ]]; then
      echo "report: $block: $stat is older than its synthesis" >&2
      status=1
      continue
    fi
    if ! line=$(awk '
        /^=== design hierarchy ===/ {kept = 1}
        /^=== .* ===$/ {sections++; inside = 1; next}
        inside && $3 == "cells" && NF == 3 {total = $1; counting = 1; next}
        counting && NF == 3 && $1 ~ /^[0-9]+$/ {
          if ($2 == "-") boxes += $1
          else if ($3 ~ /^fake/) macros += $1
          else cells += $1
          sum += $1
          next
        }
        counting {counting = 0; inside = 0}
        END {
          if (kept || sections != 1) {print "kept hierarchy, not summed"; exit 1}
          if (total == "" || sum != total) {print "cell list does not add up to its total"; exit 1}
          printf "%d %d %d\n", cells, macros, boxes
        }' "$stat"); then
      echo "report: $block: $stat: $line" >&2
      status=1
      continue
    fi
    read -r cells macros boxes <<<"$line"
    if [[ $rst -eq 1 ]]; then
      printf '   * - ``%s``\n     - %s\n     - %s\n     - ``make pnr-synth-%s``\n' \
        "$block" "$(group "$cells")" "$macros" "$block"
    else
      printf '%-22s %7s %6s %6s %s\n' "$block" "$cells" "$macros" "$boxes" "make pnr-synth-$block"
    fi
  done
  return $status
}

group() {
  sed ':a;s/\B[0-9]\{3\}\>/,&/;ta' <<<"$1"
}

rst=0
if [[ ${1:-} == --rst ]]; then
  rst=1
  shift
fi

if [[ ${1:-} == --pnr ]]; then
  shift
  [[ $# -ge 3 ]] || { echo "usage: syn/report.sh [--rst] --pnr WORK_HOME VARIANT UNIT..." >&2; exit 2; }
  pnr_report "$rst" "$@"
  exit
fi
if [[ ${1:-} == --cells ]]; then
  shift
  [[ $# -ge 3 ]] || { echo "usage: syn/report.sh [--rst] --cells WORK_HOME VARIANT BLOCK..." >&2; exit 2; }
  cells_report "$rst" "$@"
  exit
fi
top=""
if [[ ${1:-} == --top ]]; then
  top=${2:-}
  shift 2 || true
fi
if [[ $# -lt 3 ]]; then
  echo "usage: syn/report.sh [--rst] [--top DESIGN] WORK_HOME VARIANT DESIGN..." >&2
  exit 2
fi
work=$1 variant=$2
shift 2
status=0
number='^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$'

fail() {
  echo "report: $*" >&2
  status=1
}

# "corner CORNER DELAY slack VALUE", printed by syn/timing.tcl
slack_of() {
  awk -v corner="$2" -v delay="$3" \
    '$1 == "corner" && $2 == corner && $3 == delay && $4 == "slack" {print $5; exit}' "$1"
}

# "unit CHECK CORNER slack VALUE", printed by syn/top_timing.tcl
unit_slack_of() {
  awk -v check="$2" -v corner="$3" \
    '$1 == "unit" && $2 == check && $3 == corner && $4 == "slack" {print $5; exit}' "$1"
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
  if ! [[ $cells =~ ^[0-9]+$ && $macros =~ ^[0-9]+$ && $setup =~ $number && $hold =~ $number ]]; then
    fail "$design: unparsed cell count or slack in $timing"
    continue
  fi
  if [[ -z $path ]]; then
    fail "$design: no worst-path report in $timing"
    continue
  fi
  hier=flat
  grep -q 'Executing KEEP_HIERARCHY pass' "$synth_log" && hier=kept

  # The top level also gives the worst slack between units and at their reset pins.
  units=""
  if [[ $design == "$top" ]]; then
    hier="units as black boxes"
    for check in "setup WC" "hold BC" "recovery WC" "removal BC"; do
      value=$(unit_slack_of "$timing" $check)
      if ! [[ $value =~ $number ]]; then
        units=""
        break
      fi
      units+="${units:+, }$check $(round "$value")"
    done
    if [[ -z $units ]]; then
      fail "$design: no slack between units or at their reset pins in $timing"
      continue
    fi
  fi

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
    if ! [[ $setup =~ $number && $hold =~ $number ]]; then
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
  if [[ -n $units ]]; then
    if [[ $rst -eq 1 ]]; then
      echo "$design between units: $units" >&2
    else
      printf '%-20s between units: %s\n' "" "$units"
    fi
  fi
done
if [[ -n $top && " $* " != *" $top "* ]]; then
  fail "the top level $top is not among the designs"
fi
exit $status
