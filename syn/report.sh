#!/usr/bin/env bash
# Summary of one OpenROAD flow run: cells, macros, slack and routing errors
#
# usage: syn/report.sh WORK_HOME VARIANT DESIGN
set -euo pipefail
work=$1 variant=$2 design=$3
logs=$work/logs/asap7/$design/$variant
reports=$work/reports/asap7/$design/$variant

[[ -d $logs ]] || { echo "report: no run in $logs" >&2; exit 1; }

echo "== $design ($variant)"
stat=$reports/synth_stat.txt
[[ -f $stat ]] || { echo "report: no $stat" >&2; exit 1; }
awk '/ cells$/ {print "cells: " $1; exit}' "$stat"
awk '$NF ~ /^fake(ram|regfile)/ {print "macros: " $1 " " $NF}' "$stat"
grep -E '^ *Chip area' "$stat" || true

# slack per corner, from syn/timing.tcl after synthesis
if [[ -f $logs/1_3_timing.log ]]; then
  grep -E '^(corner|tns|  Macro|  Total)' "$logs/1_3_timing.log"
fi

# metrics of the later stages, as the flow writes them
python3 - "$logs" <<'PY'
import glob, json, os, sys
keys = ("timing__setup__ws", "timing__hold__ws", "timing__setup__tns",
        "drc_errors", "design__instance__count", "route__wirelength")
for path in sorted(glob.glob(os.path.join(sys.argv[1], "*.json"))):
    try:
        data = json.load(open(path))
    except (OSError, ValueError):
        continue
    for key, value in sorted(data.items()):
        if key.startswith(("finish__", "detailedroute__")) and key.endswith(keys):
            print(f"{key} {value}")
PY
