#!/usr/bin/env bash
# Run rows of the mutant table, each on its own copy of the RTL
#
# usage: dv/mutants/run.sh [--jobs N] [ID ...]
#        dv/mutants/run.sh --row ID [--keep-going]
#        dv/mutants/run.sh --summary
#   With no option the named rows run, or every row that is drawn, in CI or proved
#   equivalent, N at a time, and the summary follows. --row runs one row, whatever its
#   status, leaves its result in build/mutants/<id>.result and fails unless the row
#   is killed or proved (with --keep-going it fails only when it has no result).
#   --summary reads the whole table and those results. make mutants-ci runs each row
#   as a make job of its own with --row --keep-going and ends with --summary.
#
# A row marked "equivalent, proved by dv/mutants/equiv/ID.ys" or "ID.sby" runs its
# proof (prove.sh or miter.sh). Any other row is applied to a copy of rtl/ in
# build/mutants/<id>/rtl, and its test target is built without coverage and at -O0
# and then run, with RTL_DIR and BUILD pointing at that copy. Every run is timed with
# /usr/bin/time. This script never edits the table: a row whose line is gone or that
# does not build fails, and the table is changed by hand.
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
proof_limit=${MUTANT_PROOF_TIMEOUT:-1800}
max_waived=2
mode=all
keep_going=0
ids=()

while [[ $# -gt 0 ]]; do
  case $1 in
    --jobs) jobs=$2; shift ;;
    --row) mode=row ;;
    --summary) mode=summary ;;
    --keep-going) keep_going=1 ;;
    -*) echo "mutants: unknown option $1" >&2; exit 2 ;;
    *) ids+=("$1") ;;
  esac
  shift
done

for tool in python3 timeout make awk; do
  command -v "$tool" >/dev/null || { echo "mutants: $tool not found" >&2; exit 1; }
done
[[ -f $table ]] || { echo "mutants: no table $table" >&2; exit 1; }
mkdir -p "$out"

# field of a row by id: row_field ID COLUMN
row_field() {
  awk -F'\t' -v id="$1" -v col="$2" 'NR > 1 && $1 == id { print $col }' "$table"
}

# processor time (user and system) and peak memory from a /usr/bin/time -v report
cpu_note() {
  awk -F': ' '/User time/ { u = $2 } /System time/ { s = $2 }
    /Maximum resident/ { m = $2 }
    END { if (u == "") print "no time report"; else printf "%.1f s processor time, peak %d MB", u + s, m / 1024 }' "$1"
}

# processor time alone
cpu_seconds() {
  awk -F': ' '/User time/ { u = $2 } /System time/ { s = $2 }
    END { if (u == "") print "no time report"; else printf "%.1f s", u + s }' "$1"
}

# one test row: apply, build, run
run_test() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  local dir=$out/$id note rc
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  if ! note=$(python3 "$here/mutate.py" apply "$dir/$file" "$line" "$old" "$new"); then
    printf 'line gone\t%s:%s no longer holds the old text\n' "$file" "$line"
    return
  fi
  if ! make -C "$root" --no-print-directory -n "$target-build" >/dev/null 2>&1; then
    printf 'no build target\t%s-build is not defined\n' "$target"
    return
  fi
  if ! /usr/bin/time -v -o "$dir/build.time" make -C "$root" --no-print-directory \
    "$target-build" RTL_DIR="$dir/rtl" BUILD="$dir/build" COVERAGE=0 MUTANT_COPY=1 \
    >"$dir/build.log" 2>&1; then
    printf 'does not build\t%s\n' "$dir/build.log"
    return
  fi
  timeout "$limit" /usr/bin/time -v -o "$dir/test.time" make -C "$root" --no-print-directory \
    "$target" RTL_DIR="$dir/rtl" BUILD="$dir/build" COVERAGE=0 MUTANT_COPY=1 >"$dir/test.log" 2>&1
  rc=$?
  note="${note#applied at }, build $(cpu_seconds "$dir/build.time"), run $(cpu_seconds "$dir/test.time")"
  case $rc in
    0) printf 'survived\t%s passed, %s\n' "$target" "$note" ;;
    124) printf 'timeout\t%s ran past %s s\n' "$target" "$limit" ;;
    *) printf 'killed\t%s failed, %s\n' "$target" "$note" ;;
  esac
}

# one proof row: the script named in the status must be dv/mutants/equiv/ID.ys or .sby
run_proof() {
  local id=$1 script=$2
  local dir=$out/equiv/$id name runner tools log verdict rc
  name=$(basename "$script")
  case $name in
    "$id.ys") runner=prove.sh; tools="yosys" ;;
    "$id.sby") runner=miter.sh; tools="yosys sby" ;;
    *) printf 'proof error\tthe status names %s, not %s.ys or %s.sby\n' "$script" "$id" "$id"; return ;;
  esac
  [[ -f $root/$script ]] || { printf 'proof error\t%s does not exist\n' "$script"; return; }
  if [[ $runner == miter.sh ]]; then
    case $(sed -n '/^\[engines\]/{n;p}' "$root/$script") in
      *yices*) tools="$tools yices-smt2" ;;
      *bitwuzla*) tools="$tools bitwuzla" ;;
      *boolector*) tools="$tools boolector" ;;
      abc*) tools="$tools yosys-abc" ;;
    esac
  fi
  for tool in $tools; do
    command -v "$tool" >/dev/null || { printf 'tool missing\t%s not found\n' "$tool"; return; }
  done

  mkdir -p "$out/equiv"
  rm -rf "$dir" "$out/equiv/$id.log"
  timeout "$proof_limit" /usr/bin/time -v -o "$out/equiv/$id.time" \
    "$here/equiv/$runner" "$id" "$out/equiv" >"$out/equiv/$id.log" 2>&1
  rc=$?
  if [[ $rc -eq 124 ]]; then
    printf 'proof undecided\tran past %s s, %s\n' "$proof_limit" "$(cpu_note "$out/equiv/$id.time")"
    return
  fi

  # sby ends with PASS, FAIL (a trace from reset) or another verdict; yosys's
  # equiv_status names the pairs it could not prove
  if [[ $runner == miter.sh ]]; then
    log=$dir/sby.log
    verdict=$(grep -o 'DONE ([A-Z]*' "$log" 2>/dev/null | tail -1 | cut -c7-)
  else
    log=$dir/yosys.log
    if grep -q 'Equivalence successfully proven' "$log" 2>/dev/null; then verdict=PASS
    elif grep -q 'unproven \$equiv' "$log" 2>/dev/null; then verdict=UNPROVEN
    else verdict=""
    fi
  fi
  local cpu
  cpu=$(cpu_note "$out/equiv/$id.time")
  case $rc:$verdict in
    0:PASS) printf 'proved equivalent\t%s, %s\n' "$(basename "$script")" "$cpu" ;;
    *:FAIL) printf 'proof failed\tcounterexample in %s, %s\n' "$log" "$cpu" ;;
    *:UNPROVEN | *:UNKNOWN | *:TIMEOUT) printf 'proof undecided\t%s in %s, %s\n' "$verdict" "$log" "$cpu" ;;
    *) printf 'proof error\tno verdict, see %s, %s\n' "$out/equiv/$id.log" "$cpu" ;;
  esac
}

# one row by id, whatever its status; prints "id<TAB>result<TAB>seconds<TAB>note"
run_row() {
  local id=$1 file line old new target status start result
  file=$(row_field "$id" 3)
  line=$(row_field "$id" 4)
  old=$(row_field "$id" 5)
  new=$(row_field "$id" 6)
  target=$(row_field "$id" 8)
  status=$(row_field "$id" 9)
  start=$SECONDS
  if [[ -z $file ]]; then
    result=$(printf 'no row\t%s is not in the table' "$id")
  elif [[ ! -x /usr/bin/time ]]; then
    result=$(printf 'tool missing\t/usr/bin/time not found')
  elif [[ $status == "equivalent, proved by "* ]]; then
    result=$(run_proof "$id" "${status#equivalent, proved by }")
  else
    result=$(run_test "$id" "$file" "$line" "$old" "$new" "$target")
  fi
  printf '%s\t%s\t%d\t%s\n' "$id" "${result%%$'\t'*}" $((SECONDS - start)) "${result#*$'\t'}"
}

# every row of the table with its outcome, the counts, and the verdict
summary() {
  python3 - "$table" "$out" "$max_waived" <<'PY'
import os
import sys

table, out, max_waived = sys.argv[1], sys.argv[2], int(sys.argv[3])
lines = [l.rstrip("\n") for l in open(table, encoding="utf-8") if l.strip()]
header, rows = lines[0].split("\t"), [l.split("\t") for l in lines[1:]]

# outcome of each result, and the count it goes to
group = {
    "killed": "killed",
    "proved equivalent": "proved equivalent",
    "survived": "survived",
    "proof failed": "survived",
    "proof undecided": "undecided",
    "timeout": "undecided",
}
names = ["killed", "proved equivalent", "waived", "removed", "survived", "undecided", "not run"]
counts = dict.fromkeys(names, 0)
failed = []
report = []
seen = set()

for row in rows:
    if len(row) != len(header) or row[0] in seen:
        print(f"mutants: malformed or repeated row {row[0]}")
        failed.append(row[0])
        counts["not run"] += 1
        continue
    rid, status = row[0], row[8]
    seen.add(rid)
    result_file = os.path.join(out, rid + ".result")
    fields = None
    if os.path.isfile(result_file):
        fields = open(result_file, encoding="utf-8").read().rstrip("\n").split("\t")
        if len(fields) != 4 or fields[0] != rid:
            fields = [rid, "unreadable result", "0", result_file]

    if status.startswith("waived:"):
        outcome, note = "waived", status[len("waived:"):].strip()
    elif status.startswith("removed:"):
        outcome, note = "removed", status[len("removed:"):].strip()
    elif status == "ci" or status.startswith("equivalent, proved by ") or status == "drawn":
        if fields is None:
            outcome, note = "no result", f"{result_file} missing"
        else:
            outcome, note = fields[1], f"{fields[3]} ({fields[2]} s)"
    else:
        outcome, note = "unknown status", status

    count = {"waived": "waived", "removed": "removed"}.get(outcome, group.get(outcome, "not run"))
    counts[count] += 1
    expected = {"ci": "killed"}.get(status, "proved equivalent" if status.startswith("equivalent") else None)
    if count in ("survived", "undecided", "not run") or (expected and outcome != expected):
        failed.append(rid)
    report.append((rid, outcome, note))

width = max(len(o) for _, o, _ in report) if report else 0
for rid, outcome, note in report:
    print(f"{rid}  {outcome:<{width}}  {note}")
with open(os.path.join(out, "results.tsv"), "w", encoding="utf-8") as handle:
    handle.write("id\toutcome\tnote\n")
    for rid, outcome, note in report:
        handle.write(f"{rid}\t{outcome}\t{note}\n")

print("mutants: " + ", ".join(f"{counts[n]} {n}" for n in names) + f", {len(rows)} rows")
if counts["waived"] > max_waived:
    print(f"mutants: {counts['waived']} rows waived, at most {max_waived} allowed")
    sys.exit(1)
if failed:
    print("mutants: not killed or proved: " + " ".join(failed))
    sys.exit(1)
PY
}

if [[ $mode == summary ]]; then
  summary
  exit
fi

if [[ $mode == row ]]; then
  [[ ${#ids[@]} -eq 1 ]] || { echo "mutants: --row needs one row id" >&2; exit 2; }
  rm -f "$out/${ids[0]}.result"
  run_row "${ids[0]}" >"$out/${ids[0]}.result.part"
  mv "$out/${ids[0]}.result.part" "$out/${ids[0]}.result"
  cat "$out/${ids[0]}.result"
  [[ $keep_going -eq 1 ]] && exit 0
  case $(cut -f2 "$out/${ids[0]}.result") in
    killed | "proved equivalent") exit 0 ;;
    *) exit 1 ;;
  esac
fi

# every row that runs, or the named ones, then the summary of the whole table
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(awk -F'\t' 'NR > 1 && ($9 == "ci" || $9 == "drawn" ||
    $9 ~ /^equivalent, proved by /) { print $1 }' "$table")
fi
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} "$here/run.sh" --row {} >/dev/null
summary
