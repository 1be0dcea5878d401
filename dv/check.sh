#!/usr/bin/env bash
# Run one check and write its verdict line beside its log
#
# usage: check.sh RESULT [-t ERROR_RE] [-b BUILD_STATUS] [-s SECONDS] [-k REASON -m KNOWN_RE] -- COMMAND...
#
# The verdict is one line in RESULT: "passed NAME", or "failed NAME (CAUSE) DETAIL". The causes
# are build, timeout, killed and exit, and for tests (-t) also failed, error and nopass. The
# mutant runner reads the cause. A test listed as a known failure (-k) is "known NAME (CAUSE)
# DETAIL" instead only if its cause is failed or error and each of these lines of its log, where
# there is one, matches KNOWN_RE: the first that holds "error" in any case, the first that holds
# "TEST FAILED" and the first that matches ERROR_RE.
set -uo pipefail

result=$1
shift
error_re=""
build_status=""
seconds=0
known=""
known_re=""
while [[ $# -gt 1 && $1 != -- ]]; do
  case $1 in
    -t) error_re=$2 ;;
    -b) build_status=$2 ;;
    -s) seconds=$2 ;;
    -k) known=$2 ;;
    -m) known_re=$2 ;;
    *) break ;;
  esac
  shift 2
done
if [[ ${1-} != -- || $# -lt 2 ]]; then
  echo "check.sh: bad arguments: $*" >&2
  exit 2
fi
if [[ -n $known && ( -z $known_re || -z $error_re ) ]]; then
  echo "check.sh: a known failure (-k) is only for a test (-t) with the pattern of its failure (-m)" >&2
  exit 2
fi
shift

name=$(basename "$result")
log=$result.log
mkdir -p "$(dirname "$result")"
rm -f "$result"

# Run
cause=""
if [[ -n $build_status && $(cat "$build_status" 2>/dev/null) != 0 ]]; then
  cause="(build) see $(dirname "$build_status")/build.log"
  : >"$log"
else
  if ((seconds > 0)); then
    timeout -k 10 "$seconds" "$@" >"$log" 2>&1 </dev/null
  else
    "$@" >"$log" 2>&1 </dev/null
  fi
  rc=$?
  if ((seconds > 0 && rc == 124)); then
    cause="(timeout) no end within $seconds s"
  elif ((rc == 137)); then
    cause="(killed) ended by signal 9$( ((seconds > 0)) && echo ", at the time limit of $seconds s") or by the memory limit"
  elif [[ -n $error_re ]] && grep -q 'TEST FAILED' "$log"; then
    cause="(failed) $(grep -m1 'TEST FAILED' "$log")"
  elif [[ -n $error_re ]] && grep -Eq "$error_re" "$log"; then
    cause="(error) $(grep -Em1 "$error_re" "$log")"
  elif ((rc != 0)); then
    cause="(exit) code $rc"
  elif [[ -n $error_re ]] && ! grep -Eq '^TEST PASSED[[:space:]]*$' "$log"; then
    cause="(nopass) no TEST PASSED line"
  fi
fi

# A listed failure is known only as it was seen when it was listed
is_known() {
  local line
  [[ -n $known && ( $cause == "(failed)"* || $cause == "(error)"* ) ]] || return 1
  while IFS= read -r line; do
    grep -Eq -- "$known_re" <<<"$line" || return 1
  done < <(grep -im1 'error' "$log"; grep -m1 'TEST FAILED' "$log"; grep -Em1 -- "$error_re" "$log")
}

# Verdict
if [[ -z $cause ]]; then
  verdict="passed $name${known:+ (listed as a known failure: $known)}"
elif is_known; then
  verdict="known $name $cause; known failure: $known"
elif [[ -n $known ]]; then
  verdict="failed $name $cause; log $log; not the failure listed as known"
else
  verdict="failed $name $cause; log $log"
fi
echo "$verdict" >"$result"
echo "$verdict"
if [[ -n $error_re ]]; then
  grep '^MEASURED' "$log" | sed 's/^/    /'
fi

# Wall-clock and processor seconds of the check, for the timing of the run.
# The builtin writes to a file because a subshell would count from zero.
times >"$result.times"
awk -v name="$name" -v wall="$SECONDS" 'END {
  gsub(/[ms]/, " "); split($0, field, " ")
  printf "%s wall %d cpu %d\n", name, wall, field[1] * 60 + field[2] + field[3] * 60 + field[4]
}' "$result.times" >"$result.time"
rm -f "$result.times"
exit 0
