#!/usr/bin/env bash
# Draw one-line RTL faults for a unit and append them to the mutant table
#
# usage: dv/mutants/draw.sh UNIT RTL_SUBDIR COUNT SEED [TEST_TARGET]
#   e.g. dv/mutants/draw.sh inport rtl/inport 6 1 test-inport
set -euo pipefail

if [[ $# -lt 4 || $# -gt 5 ]]; then
  echo "usage: $0 UNIT RTL_SUBDIR COUNT SEED [TEST_TARGET]" >&2
  exit 2
fi
unit=$1
rtl_dir=${2%/}
count=$3
seed=$4
target=${5:-test-$unit}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}

cd "$root"
for tool in python3 shuf openssl; do
  command -v "$tool" >/dev/null || { echo "draw: $tool not found" >&2; exit 1; }
done
[[ -d $rtl_dir ]] || { echo "draw: no directory $rtl_dir" >&2; exit 1; }
[[ -f $table ]] || { echo "draw: no table $table" >&2; exit 1; }

# shuf takes its randomness from a keystream, so one seed always gives one order
seeded_stream() {
  openssl enc -aes-256-ctr -md sha256 -pass "pass:$1" -nosalt </dev/zero 2>/dev/null
}

candidates=$(mktemp)
shuffled=$(mktemp)
trap 'rm -f "$candidates" "$shuffled"' EXIT

python3 "$here/mutate.py" list "$rtl_dir" >"$candidates"
if [[ ! -s $candidates ]]; then
  echo "draw: no candidate lines under $rtl_dir" >&2
  exit 1
fi
shuf --random-source=<(seeded_stream "$seed") "$candidates" >"$shuffled"

python3 "$here/mutate.py" pick "$table" "$unit" "$target" "$count" <"$shuffled"
