#!/usr/bin/env bash
# Equivalence of one part of the design: synthesis of the module on its own,
# its reference, and the check within a wall budget. The last line of the
# output is the verdict with the time and peak memory of each step.
#
# usage: eqcheck_part.sh FOLDER TOP BOXES PARAMETERS BUDGET THREADS SDC SOURCES LIBRARY...
# BOXES and PARAMETERS are one word each, names and NAME=VALUE parted by spaces.
set -uo pipefail

folder=$1
top=$2
boxes=$3
parameters=$4
budget=$5
threads=$6
sdc=$7
sources=$8
shift 8
libraries=("$@")

flags=()
for parameter in $parameters; do
  flags+=(-G "$parameter")
done
for box in $boxes; do
  flags+=(--blackbox "$box")
done
lib_flags=()
for library in "${libraries[@]}"; do
  lib_flags+=(--lib "$library")
done

# Seconds and peak memory of one step, from the last line of the time file of
# GNU time, which puts a line of the exit status ahead of it after a failure
measure() {
  local last
  last=$(tail -1 "$1" 2>/dev/null)
  awk 'NF == 2 {printf "%.0f s, %.1f GB", $1, $2 / 1048576; next} {printf "not measured"}' <<<"$last"
}

# The checker refuses inputs in its working folder, so they go one below
rm -rf "$folder" && mkdir -p "$folder/in" || exit 5
root=$PWD

/usr/bin/time -o "$folder/synth.time" -f '%e %M' \
  gatesyn tools/synth_part.tcl "$folder/in" "$sdc" "$sources" "$threads" "$top" "$boxes" "$parameters" \
  "${libraries[@]}" >"$folder/synth.log" 2>&1
status=$?
if ((status != 0)); then
  tail -5 "$folder/synth.log"
  echo "not proved $top: synthesis failed (exit $status), see $folder/synth.log"
  exit 5
fi
if grep -m5 'SDC-002' "$folder/synth.log"; then
  echo "not proved $top: constraints not applied, see $folder/synth.log"
  exit 5
fi
cells=$(sed -n 's/^cells \([0-9]*\)$/\1/p' "$folder/synth.log" | tail -1)

gatesyn ref --top "$top" -D GTM_MACROS --modules-apart --boxes-by-parameters "${flags[@]}" \
  "${lib_flags[@]}" --findings "$folder/in/findings.txt" -o "$folder/in/ref.v" -f "$sources" \
  >"$folder/ref.log" 2>&1
status=$?
if ((status != 0)); then
  tail -5 "$folder/ref.log"
  echo "not proved $top: reference not written (exit $status), see $folder/ref.log"
  exit 5
fi

tools/eqcheck_job.sh "$folder/in" "$top" i_clk "$budget" "$threads" "${libraries[@]}" >"$folder/job.yaml" || exit 5

cd "$folder" || exit 5
/usr/bin/time -o check.time -f '%e %M' eqcheck --config job.yaml >eqcheck.log 2>&1
status=$?
cd "$root" || exit 5

figures="$cells cells; synthesis $(measure "$folder/synth.time"); check $(measure "$folder/check.time")"
case $status in
  0) echo "proved $top: $figures" ;;
  1) echo "not proved $top: not equivalent, see $folder/report.json; $figures" ;;
  2) echo "not proved $top: no answer within $budget s; $figures" ;;
  *) echo "not proved $top: the checker ended with exit $status, see $folder/eqcheck.log; $figures" ;;
esac
exit $status
