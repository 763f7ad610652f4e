#!/bin/bash
# Check one model configuration: run.sh MODEL OUTDIR NAME EXPECT [CONST=VALUE ...]
# EXPECT is "pass" or the text of the error the configuration must report.
set -u

model=$1
outdir=$2
name=$3
expect=$4
shift 4

# The five-minute limit is on the verifier's CPU time, so that a busy machine does not
# fail a run. A wall-clock limit of four times that still stops a stuck run.
limit=300
wall_limit=1200

# One verifier thread. With two, the order in which the threads find states changes
# from run to run, and in some runs the liveness pass of the credit model did not end
# within the limit.
threads=1

mkdir -p "$outdir"
source="$outdir/$name.m"
log="$outdir/$name.log"

# constants are overridden in a copy, the model keeps its defaults
cp "$model" "$source" || exit 1
for setting in "$@"; do
  key=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $key : [0-9]*;" "$source"; then
    echo "FAIL $name: no constant $key in $model"
    exit 1
  fi
  sed -i "s/^  $key : [0-9]*;/  $key : $value;/" "$source"
done

begin=$(date +%s)
if ! rumur --quiet --pack-state off --threads "$threads" --deadlock-detection off \
  --colour off --output "$outdir/$name.c" "$source"; then
  echo "FAIL $name: rumur did not translate the model"
  exit 1
fi
if ! cc -std=c11 -O2 -mcx16 -o "$outdir/$name" "$outdir/$name.c" -lpthread; then
  echo "FAIL $name: the verifier did not compile"
  exit 1
fi

TIMEFORMAT=%U
start=$(date +%s)
cpu=$({ time (ulimit -t "$limit"; timeout "$wall_limit" "$outdir/$name" >"$log" 2>&1); } 2>&1)
status=$?
seconds=${cpu%.*}
total=$(($(date +%s) - begin))
states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

if [ "$status" -eq 124 ] || [ "$status" -eq 152 ] || [ "$status" -eq 137 ]; then
  echo "FAIL $name: no result within $limit s of CPU time or $wall_limit s in all"
  exit 1
fi

if grep -q "No error found" "$log"; then
  found=pass
elif grep -q "error(s) found" "$log"; then
  found=$(sed -n '/error trace for the error/{n;n;p;}' "$log" | sed 's/^[[:space:]]*//' | head -n 1)
else
  echo "FAIL $name: verifier stopped without a result (exit $status)"
  exit 1
fi

if [ "$expect" = pass ]; then
  if [ "$found" = pass ]; then
    echo "PASS $name: no error, $states states, verifier $seconds s of CPU time, $total s in all"
    exit 0
  fi
  echo "FAIL $name: $found (see $log)"
  exit 1
fi

case "$found" in
  *"$expect"*)
    echo "PASS $name: expected counterexample '$expect', $states states, verifier $seconds s of CPU time, $total s in all"
    exit 0
    ;;
esac
echo "FAIL $name: expected '$expect', got '$found' (see $log)"
exit 1
