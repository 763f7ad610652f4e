#!/bin/sh
# Reset from X on the router netlist run unit by unit, until the unit traces settle
# Usage: reset_units.sh <dir> <rounds> [jobs], with top.vvp, unit<j>.vvp and units.txt in <dir>
set -u
dir=$1
rounds=$2
jobs=${3:-1}
vvp=${VVP:-vvp}
here=$(cd "$(dirname "$0")" && pwd)

fail() {
  echo "FAIL: $*"
  exit 1
}

[ -s "$dir/units.txt" ] || fail "no unit list in $dir"
[ -f "$dir/top.vvp" ] || fail "no top-level build in $dir"

# Each round runs the top level on the unit outputs of the round before (all X in
# round 0) and then every unit on the inputs that the top level recorded. The traces
# have settled when a top-level run records the same unit inputs as the one before.
round=0
while [ "$round" -lt "$rounds" ]; do
  now=$dir/round$round
  start=$(date +%s)
  rm -rf "$now"
  mkdir -p "$now"
  replay=
  [ "$round" -gt 0 ] && replay=+replay_dir=$dir/round$((round - 1))
  (cd "$dir" && $vvp -n top.vvp +record_dir="$now" $replay) > "$now/top.log" 2>&1 ||
    fail "round $round: top-level run exited with an error (see $now/top.log)"
  grep -q -E '^(PASS|FAIL)' "$now/top.log" || fail "round $round: no verdict in $now/top.log"

  if [ "$round" -gt 0 ]; then
    settled=1
    while read -r unit distinct module instance; do
      cmp -s "$now/u$unit.in" "$dir/round$((round - 1))/u$unit.in" || settled=0
    done < "$dir/units.txt"
    if [ "$settled" -eq 1 ]; then
      echo "gates-reset: the unit traces settled after $round rounds"
      failed=0
      while read -r unit distinct module instance; do
        log=$dir/round$((round - 1))/u$unit.log
        grep -q '^PASS' "$log" || { echo "unit $unit ($instance): $(grep -m 1 -E '^(FAIL|ERROR)' "$log")"; failed=1; }
      done < "$dir/units.txt"
      # unit pins left X over the checked cycles, for the record
      : > "$dir/x_pins.txt"
      while read -r unit distinct module instance; do
        awk -v unit="$instance" -v first=16 -v last=144 -f "$here/x_pins.awk" \
          "$dir/unit$distinct.in_pins" "$now/u$unit.in" >> "$dir/x_pins.txt" || fail "bad trace of unit $unit"
        awk -v unit="$instance" -v first=16 -v last=144 -f "$here/x_pins.awk" \
          "$dir/unit$distinct.out_pins" "$dir/round$((round - 1))/u$unit.out" >> "$dir/x_pins.txt" ||
          fail "bad trace of unit $unit"
      done < "$dir/units.txt"
      echo "gates-reset: $(wc -l < "$dir/x_pins.txt") unit ports with an X bit after reset (x_pins.txt)"
      grep -E '^(ERROR|PASS|FAIL)' "$now/top.log" | head -12
      [ "$failed" -eq 0 ] || fail "a unit flop saw an X reset pin"
      grep -q '^PASS' "$now/top.log" || fail "a control output was unknown at the top level"
      exit 0
    fi
  fi

  # The units of a round are independent, so they run up to jobs at a time. Only the
  # index and the build number go through xargs, because a module name can hold
  # backslashes.
  while read -r unit distinct module instance; do
    [ -f "$dir/unit$distinct.vvp" ] || fail "no build of unit $distinct"
  done < "$dir/units.txt"
  cut -d ' ' -f 1,2 "$dir/units.txt" | xargs -P "$jobs" -L 1 sh -c '
    timer=
    [ -x /usr/bin/time ] && timer="/usr/bin/time -v -o $2/u$3.time"
    (cd "$0" && $timer "$1" -n "unit$4.vvp" +unit="$3" +replay_dir="$2" +record_dir="$2") \
      > "$2/u$3.log" 2>&1
    echo $? > "$2/u$3.status"' "$dir" "$vvp" "$now"
  while read -r unit distinct module instance; do
    [ "$(cat "$now/u$unit.status" 2>/dev/null)" = 0 ] ||
      fail "round $round: unit $unit ($instance) exited with an error"
    grep -q -E '^(PASS|FAIL)' "$now/u$unit.log" || fail "round $round: no verdict for unit $unit"
    [ -s "$now/u$unit.out" ] || fail "round $round: unit $unit wrote no trace"
  done < "$dir/units.txt"
  largest=$(cat "$now"/u*.time 2>/dev/null |
    awk '/Maximum resident/ {if ($6 > most) most = $6} END {printf "%.1f", most / 1048576}')
  echo "gates-reset: round $round done in $(($(date +%s) - start)) s (largest unit run $largest GB)," \
    "$(grep -c '^ERROR' "$now/top.log") cycles with an unknown control output"
  round=$((round + 1))
done
fail "the unit traces had not settled after $rounds rounds"
