#!/usr/bin/env bash
# Prove a mutant equivalent to the RTL
#
# usage: dv/mutants/equiv/prove.sh ID [BUILD_DIR]
# The mutant is applied to a copy of rtl/, the modules of the files named on the
# "# files:" line of dv/mutants/equiv/ID.ys are renamed gold_ and mutant_ in the two
# copies, and yosys runs ID.ys on them. The script pairs every signal of the two
# copies (equiv_make) and must end with every pair proved (equiv_status -assert).
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
id=$1
work=$(realpath -m "${2:-$root/build/equiv}")/$id
script=$here/$id.ys
[[ -f $script ]] || { echo "prove: no $script" >&2; exit 1; }
command -v yosys >/dev/null || { echo "prove: yosys not found" >&2; exit 1; }

files=$(sed -n 's/^# files: //p' "$script")
[[ -n $files ]] || { echo "prove: $script has no files line" >&2; exit 1; }
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[[ -n $row ]] || { echo "prove: $id is not in the table" >&2; exit 1; }

rm -rf "$work"
mkdir -p "$work/gold" "$work/mutant"
cp -r "$root/rtl" "$work/gold/rtl"
cp -r "$root/rtl" "$work/mutant/rtl"
python3 "$root/dv/mutants/mutate.py" apply "$work/mutant/$(cut -f3 <<<"$row")" "$(cut -f4 <<<"$row")" \
  "$(cut -f5 <<<"$row")" "$(cut -f6 <<<"$row")"

# rename the modules of the file list in each copy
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

cd "$work"
TMPDIR=/tmp yosys -l "$work/yosys.log" -q "$script" >/dev/null 2>&1 ||
  { tail -20 "$work/yosys.log"; echo "prove: $id not proved" >&2; exit 1; }
grep -q "Equivalence successfully proven" "$work/yosys.log" ||
  { echo "prove: $id has no proof line in $work/yosys.log" >&2; exit 1; }
echo "prove: $id equivalent, $(grep -o '[0-9]* are proven' "$work/yosys.log") of its paired signals"
