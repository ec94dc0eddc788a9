#!/usr/bin/env bash
# ============================================================================
# full_case.sh : one full-size case, simulation and frame check
# ============================================================================
# usage: full_case.sh CASE SIMULATOR FOLDER PYTHON [PLUSARGS...]
set -u
name=$1
simulator=$2
folder=$3
python=$4
shift 4

usage() {
  awk -v step="$1" -F': ' '/Maximum resident/ {kb = $NF} /Elapsed/ {wall = $NF}
    END {printf "%s: peak memory %d MB, wall time %s\n", step, kb / 1024, wall}' "$2"
}

rm -rf "$folder" && mkdir -p "$folder"
/usr/bin/time -v -o "$folder/model.time" "$python" dv/model/full_cases.py "$name" "$folder"
model=$?
usage model "$folder/model.time"
[ $model -eq 0 ] || exit 1

/usr/bin/time -v -o "$folder/simulator.time" "$simulator" +case="$folder" "$@"
simulation=$?
"$python" dv/model/check.py "$folder"
frames=$?
usage simulator "$folder/simulator.time"
[ $simulation -eq 0 ] && [ $frames -eq 0 ] || exit 1

# The model writes the view files again, so a passing run drops them
rm -f "$folder"/views*.txt
