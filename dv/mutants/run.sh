#!/usr/bin/env bash
# Run rows of the mutant table, each on its own copy of the RTL
#
# usage: dv/mutants/run.sh [--ci] [--jobs N] [ID ...]
#        dv/mutants/run.sh --row ID
#        dv/mutants/run.sh --summary ID ...
#   --ci runs the rows whose status is "ci", otherwise every row still in the table
#   (status "drawn" or "ci"); IDs pick rows by id. --row runs one row and leaves its
#   result in build/mutants/<id>.result, and --summary gathers those results as a full
#   run would. make mutants-ci uses the last two, so that each row is one make job.
#
# Each row's RTL file is changed in build/mutants/<id>/rtl, and its test target is
# built without coverage and at -O0 and then run, with RTL_DIR and BUILD pointing at
# that copy. Results go to
# build/mutants/results.tsv. A row that does not build, or whose line is gone, is
# marked removed in the table. A wall-clock time-out is not a kill.
set -uo pipefail

# Each row runs its own make. The job and keep-going flags of a calling make are not
# meant for it.
unset MAKEFLAGS MFLAGS

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
out=${MUTANT_BUILD:-$root/build/mutants}
jobs=${MUTANT_JOBS:-4}
limit=${MUTANT_TIMEOUT:-900}
ci=0
mode=all
ids=()

while [[ $# -gt 0 ]]; do
  case $1 in
    --ci) ci=1 ;;
    --jobs) jobs=$2; shift ;;
    --row) mode=row ;;
    --summary) mode=summary ;;
    *) ids+=("$1") ;;
  esac
  shift
done

for tool in python3 timeout make; do
  command -v "$tool" >/dev/null || { echo "mutants: $tool not found" >&2; exit 1; }
done
[[ -f $table ]] || { echo "mutants: no table $table" >&2; exit 1; }

# one row: apply, build, run; prints "id<TAB>result<TAB>seconds<TAB>note"
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  local dir=$out/$id start note rc
  start=$SECONDS
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  if ! note=$(python3 "$here/mutate.py" apply "$dir/$file" "$line" "$old" "$new"); then
    printf '%s\tline gone\t%d\t%s\n' "$id" $((SECONDS - start)) "$note"
    return
  fi
  if ! make -C "$root" --no-print-directory -n "$target-build" >/dev/null 2>&1; then
    printf '%s\tno build target\t%d\t%s-build is not defined\n' "$id" $((SECONDS - start)) "$target"
    return
  fi
  if ! make -C "$root" --no-print-directory "$target-build" RTL_DIR="$dir/rtl" \
    BUILD="$dir/build" COVERAGE=0 MUTANT_COPY=1 >"$dir/build.log" 2>&1; then
    printf '%s\tdoes not build\t%d\t%s\n' "$id" $((SECONDS - start)) "$dir/build.log"
    return
  fi
  timeout "$limit" make -C "$root" --no-print-directory "$target" RTL_DIR="$dir/rtl" \
    BUILD="$dir/build" COVERAGE=0 MUTANT_COPY=1 >"$dir/test.log" 2>&1
  rc=$?
  case $rc in
    0) printf '%s\tsurvived\t%d\t%s\n' "$id" $((SECONDS - start)) "$note" ;;
    124) printf '%s\ttimeout\t%d\tafter %ss\n' "$id" $((SECONDS - start)) "$limit" ;;
    *) printf '%s\tkilled\t%d\t%s\n' "$id" $((SECONDS - start)) "$dir/test.log" ;;
  esac
}
export -f run_row
export root here out limit

mkdir -p "$out"
if [[ $mode != all && ${#ids[@]} -eq 0 ]]; then
  echo "mutants: --$mode needs row ids" >&2
  exit 1
fi
selected=$out/selected.tsv
[[ $mode == row ]] && selected=$out/${ids[0]}.selected
python3 - "$table" "$ci" "${ids[@]}" >"$selected" <<'PY'
import sys
table, ci, ids = sys.argv[1], sys.argv[2] == "1", set(sys.argv[3:])
rows = [l.rstrip("\n").split("\t") for l in open(table, encoding="utf-8") if l.strip()]
for row in rows[1:]:
    if len(row) != 9:
        sys.exit(f"mutants: malformed row {row[0] if row else '?'}")
    rid, status = row[0], row[8]
    if ids:
        if rid in ids:
            print("\t".join(row))
    elif status == "ci" or (status == "drawn" and not ci):
        print("\t".join(row))
PY
[[ $? -eq 0 ]] || exit 1

if [[ ! -s $selected ]]; then
  echo "mutants: no rows selected (none in the table has status ci yet)"
  [[ $ci -eq 1 ]] && exit 0
  exit 1
fi

if [[ $mode == row ]]; then
  IFS=$'\t' read -r id unit file line old new class target status <"$selected"
  run_row "$id" "$file" "$line" "$old" "$new" "$target" >"$out/$id.result"
  cat "$out/$id.result"
  exit 0
fi

results=$out/results.tsv
printf 'id\tresult\tseconds\tnote\n' >"$results"
if [[ $mode == summary ]]; then
  # a row without a result file did not run, which is no kill
  while IFS=$'\t' read -r id rest; do
    if [[ -s $out/$id.result ]]; then
      cat "$out/$id.result"
    else
      printf '%s\tno result\t0\t%s missing\n' "$id" "$out/$id.result"
    fi
  done <"$selected" | sort >>"$results"
else
  while IFS=$'\t' read -r id unit file line old new class target status; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$target"
  done <"$selected" | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$@"' _ | sort >>"$results"
fi

# rows that no longer build or whose line is gone leave the table
python3 - "$table" "$results" <<'PY'
import sys
table, results = sys.argv[1], sys.argv[2]
removed = {}
for line in open(results, encoding="utf-8").readlines()[1:]:
    rid, result = line.split("\t")[:2]
    if result in ("does not build", "line gone"):
        removed[rid] = "removed: " + result
if removed:
    lines = open(table, encoding="utf-8").readlines()
    with open(table, "w", encoding="utf-8") as handle:
        for line in lines:
            row = line.rstrip("\n").split("\t")
            if row[0] in removed:
                row[8] = removed[row[0]]
                line = "\t".join(row) + "\n"
            handle.write(line)
    print("mutants: table updated, rows removed:", " ".join(sorted(removed)))
PY

cat "$results"
total=$(($(wc -l <"$results") - 1))
killed=$(awk -F'\t' '$2 == "killed"' "$results" | wc -l)
echo "mutants: $killed of $total killed"
[[ $killed -eq $total ]]
