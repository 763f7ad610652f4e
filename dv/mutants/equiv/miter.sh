#!/usr/bin/env bash
# Prove a reset-value mutant equivalent to the RTL from reset
#
# usage: dv/mutants/equiv/miter.sh ID [BUILD_DIR]
# The mutant is applied to a copy of rtl/, the modules of the files named on the
# "# files:" line of dv/mutants/equiv/ID.sby are renamed gold_ and mutant_, and
# miter.py writes a miter of the "# top:" module at the "# params:" values, which
# holds reset in the first cycle and compares every output while reset is released.
# An output named on a "# qualify:" line is compared only while its valid is set.
# sby runs ID.sby on it and must end with PASS.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
id=$1
work=$(realpath -m "${2:-$root/build/equiv}")/$id
config=$here/$id.sby
[[ -f $config ]] || { echo "miter: no $config" >&2; exit 1; }
for tool in yosys sby; do
  command -v $tool >/dev/null || { echo "miter: $tool not found" >&2; exit 1; }
done

files=$(sed -n 's/^# files: //p' "$config")
top=$(sed -n 's/^# top: //p' "$config")
params=$(sed -n 's/^# params: //p' "$config")
[[ -n $files && -n $top ]] || { echo "miter: $config needs files and top lines" >&2; exit 1; }
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[[ -n $row ]] || { echo "miter: $id is not in the table" >&2; exit 1; }

rm -rf "$work"
mkdir -p "$work/gold" "$work/mutant"
cp -r "$root/rtl" "$work/gold/rtl"
cp -r "$root/rtl" "$work/mutant/rtl"
python3 "$root/dv/mutants/mutate.py" apply "$work/mutant/$(cut -f3 <<<"$row")" "$(cut -f4 <<<"$row")" \
  "$(cut -f5 <<<"$row")" "$(cut -f6 <<<"$row")"

modules=$(cd "$root" && sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $files)
for side in gold mutant; do
  : >"$work/$side.v"
  for f in $files; do
    text=$(cat "$work/$side/$f")
    for m in $modules; do text=$(sed "s/\b$m\b/${side}_$m/g" <<<"$text"); done
    printf '%s\n' "$text" >>"$work/$side.v"
  done
done
cp "$root"/rtl/include/*.vh "$work/"
for f in $files; do cp "$root/$(dirname "$f")"/*.vh "$work/" 2>/dev/null || true; done

# port list of the top at the chosen parameters
cd "$work"
gflags=$(tr ',' '\n' <<<"$params" | sed -n 's/^\(.*\)$/-G \1/p' | tr '\n' ' ')

# "# expose: state" flattens each copy at the chosen parameters and makes every flop,
# RAM word included, an output. The miter then compares the whole state, which makes
# the property inductive, and a k-induction engine can decide it.
if grep -q '^# expose: state' "$config"; then
  # "# expose-wire: NAME ..." also makes these internal wires outputs, to qualify others
  wires=$(sed -n 's/^# expose-wire: //p' "$config" | tr ' ' '\n' | sed -n 's/^\(..*\)$/expose w:\1;/p' | tr '\n' ' ')
  for side in gold mutant; do
    TMPDIR=/tmp yosys -q -l "expose_$side.log" -p "read_slang -I . --top ${side}_$top $gflags $side.v; \
      hierarchy -top ${side}_$top; proc; flatten; memory -nomap; memory_map; opt_clean; \
      $wires expose -dff; opt_clean; bmuxmap; bwmuxmap; demuxmap; techmap t:\$shift t:\$shiftx; opt_clean; write_verilog -noattr $side.x.v" \
      >/dev/null 2>&1 || { tail -20 "expose_$side.log"; echo "miter: cannot expose $top" >&2; exit 1; }
    mv "$side.x.v" "$side.v"
  done
  params=""
  gflags=""
fi

TMPDIR=/tmp yosys -q -l ports.log -p "read_slang -I . --top gold_$top $gflags gold.v; write_json ports.json" \
  >/dev/null 2>&1 || { tail -20 ports.log; echo "miter: cannot read $top" >&2; exit 1; }
python3 "$here/miter.py" ports.json "$top" "$params" miter.sv "$config"
cp "$config" "$work/$id.sby"
TMPDIR=/tmp sby -f "$id.sby" >sby.log 2>&1 || true
tail -5 sby.log
grep -q "DONE (PASS" sby.log || { echo "miter: $id not proved, see $work/sby.log" >&2; exit 1; }
echo "miter: $id equivalent from reset"
