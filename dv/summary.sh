#!/usr/bin/env bash
# Count the verdicts of the checks named, list those that did not pass, and
# close with the line "N passed, N failed". A missing verdict is a failure.
#
# usage: summary.sh [-n NOTE] RESULT...
# NOTE is printed on the line before the closing count.
set -uo pipefail

note=""
if [[ ${1-} == -n ]]; then
  note=$2
  shift 2
fi
passed=0
failed=0
known=0
for result in "$@"; do
  line=""
  [[ -s $result ]] && read -r line <"$result"
  case $line in
    passed\ *) passed=$((passed + 1)) ;;
    known\ *)
      known=$((known + 1))
      echo "$line"
      ;;
    failed\ *)
      failed=$((failed + 1))
      echo "$line"
      ;;
    *)
      failed=$((failed + 1))
      echo "failed $(basename "$result") (missing) no verdict was written"
      ;;
  esac
done

if (($# == 0)); then
  echo "no checks were listed"
fi
if ((known > 0)); then
  echo "$known known failures, listed above and not counted below"
fi
if [[ -n $note ]]; then
  echo "$note"
fi
echo "$passed passed, $failed failed"
((failed == 0))
