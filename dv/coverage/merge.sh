#!/usr/bin/env bash
# Merge the coverage data of the tests that passed, annotate the sources and
# write the verdict of the figures against the goal
#
# usage: merge.sh RESULT COVERAGE_DIR GOAL KNOWN_REASON TEST...
#
# COVER_KNOWN names covergroups or bins that may stay unhit, for the reason
# in COVER_REASON.
set -uo pipefail

result=$1
folder=$2
goal=$3
known=$4
shift 4
log=$result.log
mkdir -p "$(dirname "$result")"
rm -f "$result"

verdict() {
  echo "$1" >"$result"
  echo "$1"
}

# Data of the tests that passed; a test that failed leaves its points out
data=()
left_out=()
for test in "$@"; do
  line=""
  [[ -s $(dirname "$result")/coverage.$test ]] && read -r line <"$(dirname "$result")/coverage.$test"
  if [[ $line == passed\ * ]]; then
    if [[ ! -s $folder/data/$test.dat ]]; then
      verdict "failed coverage (missing) $test passed and wrote no coverage data"
      exit 0
    fi
    data+=("$folder/data/$test.dat")
  else
    left_out+=("$test")
  fi
done
if ((${#data[@]} == 0)); then
  verdict "failed coverage (missing) no test passed, so there is nothing to merge"
  exit 0
fi

# Merge, annotate and count
{
  verilator_coverage --write "$folder/merged.dat" "${data[@]}" &&
    rm -rf "$folder/annotated" &&
    verilator_coverage --annotate "$folder/annotated" "$folder/merged.dat" >/dev/null &&
    python3 dv/coverage/report.py "$folder/merged.dat" --goal "$goal" \
      --exclusions dv/coverage/exclusions.txt --uncovered "$folder/uncovered.txt" \
      --known-unhit "${COVER_KNOWN-}"
} >"$log" 2>&1
status=$?
grep -E '^(MEASURED|COVER) ' "$log" | sed 's/^/    /'
measured=$(grep '^MEASURED' "$log" | sed 's/.*: //' | paste -sd ';' - | sed 's/;/; /g')
missing=""
((${#left_out[@]})) && missing="; left out, since they did not pass: ${left_out[*]}"

case $status in
  0) verdict "passed coverage ($measured)$missing" ;;
  3)
    if [[ -n $known ]]; then
      verdict "known coverage (goal) $measured$missing; known failure: $known"
    else
      verdict "failed coverage (goal) $measured$missing; log $log"
    fi
    ;;
  4) verdict "failed coverage (cover) $measured$missing; cover points not hit, see $log" ;;
  5) verdict "known coverage (cover) $measured$missing; known failure: ${COVER_REASON-}" ;;
  *) verdict "failed coverage (error) the figures could not be computed; log $log" ;;
esac
exit 0
