#!/usr/bin/env bash
# Apply one mutant row to a copy of the tree and run its test there
#
# usage: run.sh --list               enabled rows, as id:test
#        run.sh --status [RESULT...]  how many rows ran, and the count of each
#                                     verdict in the results given
#        run.sh ID RESULT BASELINE
#
# BASELINE is the verdict of the row's test on the design itself. The verdict
# in RESULT is "passed" for a killed mutant or one proved equivalent, "failed"
# for a survivor, a proof that does not pass, a build failure (the row is to
# be removed), a line that is gone (likewise), a wall-clock time-out or a test
# that does not pass on the design, and "known" for a waived survivor. The
# testbench's cycle watchdog counts as a kill. A row listed in proofs.txt is
# not run against its test: its verdict is the proof's.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
units=$here/units.txt
waivers=$here/waivers.txt
unkilled=$here/unkilled.txt
proofs=$here/proofs.txt

rows() { grep -v '^#' "$table" | awk -F'\t' 'NR > 1 && NF >= 8'; }
reason_in() { awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$1" 2>/dev/null; }
proof_of() { grep -v '^#' "$proofs" 2>/dev/null | awk -F'\t' -v id="$id" '$1 == id { print $2, $3 }'; }
enabled_units() { sed 's/#.*//' "$units" | awk 'NF { print $1 }'; }
is_enabled() { enabled_units | grep -qx "$1"; }

case ${1-} in
  --list)
    rows | while IFS=$'\t' read -r id unit _ _ _ _ _ test; do
      if is_enabled "$unit"; then echo "$id:$test"; fi
    done
    exit 0
    ;;
  --status)
    total=$(rows | wc -l)
    enabled=$("$0" --list | wc -l)
    list=$(enabled_units | tr '\n' ' ')
    if ((total == 0)); then
      echo "mutants: the table holds no rows yet, so no mutant ran"
    elif ((enabled == 0)); then
      echo "mutants: none of the $total rows belongs to an enabled unit, so no mutant ran"
    else
      echo "mutants: $enabled of $total rows ran, from the enabled units: ${list% }"
    fi
    shift
    if (($# > 0)); then
      killed=0 proved=0 waived=0 survived=0 other=0
      for result in "$@"; do
        kind=""
        [[ -s $result ]] && read -r _ _ kind _ <"$result"
        case $kind in
          "(killed)") killed=$((killed + 1)) ;;
          "(proved)") proved=$((proved + 1)) ;;
          "(waived)") waived=$((waived + 1)) ;;
          "(survived)") survived=$((survived + 1)) ;;
          *) other=$((other + 1)) ;;
        esac
      done
      echo "mutants: $killed killed, $proved proved equivalent, $waived waived," \
        "$survived survived, $other with no verdict of these (not proved, not built," \
        "line gone, time-out or no baseline)"
    fi
    exit 0
    ;;
esac

id=$1
result=$2
baseline=${3-}
name=$(basename "$result")
mkdir -p "$(dirname "$result")"
rm -f "$result"

# The verdict, after the copy of the tree is removed: a hundred copies with
# their models would fill the disk. The logs that a verdict names are kept,
# with the seconds of the build and of the test.
verdict() {
  if [[ -n ${work-} && -d $work/src ]]; then
    cp -f "$work/src/build/verilator/"*/build.log "$work/build.log" 2>/dev/null
    cp -f "$work/src/build/results/test.$test.verilator.log" "$work/test.log" 2>/dev/null
    cp -f "$work/src/build/verilator/"*/build.time "$work/build.time" 2>/dev/null
    cp -f "$work/src/build/results/test.$test.verilator.time" "$work/test.time" 2>/dev/null
    rm -rf "$work/src"
  fi
  echo "$1" >"$result"
  echo "$1"
  exit 0
}

row=$(rows | awk -F'\t' -v id="$id" '$1 == id')
[[ -n $row ]] || verdict "failed $name (missing) no row $id in the table"
IFS=$'\t' read -r _ unit file line kind old new test <<<"$row"
label="$file:$line ($unit, $kind)"

# Proof of equivalence, in place of the test
proof=$(proof_of)
if [[ -n $proof ]]; then
  read -r job size <<<"$proof"
  log=$root/build/equiv/$id.log
  mkdir -p "$(dirname "$log")"
  start=$SECONDS
  timeout -k 30 "${PROOF_TIMEOUT:-1200}" "$here/equiv/run.sh" "$id" "$job" "$size" >"$log" 2>&1
  status=$?
  seconds=$((SECONDS - start))
  case $status in
    0) verdict "passed $name (proved) $label equivalent to the design by $job at size $size in $seconds s" ;;
    124 | 137) verdict "failed $name (not proved) $label: $job at size $size ran past ${PROOF_TIMEOUT:-1200} s; log $log" ;;
    *) verdict "failed $name (not proved) $label: $job at size $size ended with status $status in $seconds s; log $log" ;;
  esac
fi

# The test must pass on the design before a failure can count as a kill
read -r baseline_status _ <"$baseline" 2>/dev/null
[[ ${baseline_status-} == passed ]] ||
  verdict "failed $name (baseline) $test does not pass on the design, so $label was not run"

# Copy of the tree
work=$root/build/mutants/$id
rm -rf "$work"
mkdir -p "$work/src"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work/src" -xf -

# Fault: the row's line, or the one line elsewhere in the file with its old text
OLD=$old NEW=$new LINE=$line awk '
  function trim(text) { sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); return text }
  { text[NR] = $0; if (trim($0) == ENVIRON["OLD"]) hits[++count] = NR }
  END {
    target = ENVIRON["LINE"] + 0
    if (trim(text[target]) != ENVIRON["OLD"]) target = (count == 1) ? hits[1] : 0
    if (!target) exit 3
    for (n = 1; n <= NR; n++) {
      if (n == target) { match(text[n], /^[ \t]*/); print substr(text[n], 1, RLENGTH) ENVIRON["NEW"] }
      else print text[n]
    }
  }' "$work/src/$file" >"$work/mutated" ||
  verdict "failed $name (gone) the line of $label is gone, so the row is to be removed"
mv "$work/mutated" "$work/src/$file"

# Test run on the copy, with its own build folder. The model is built with the
# flags of the design's own, whose files the compiler cache then holds.
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$work/src" --no-print-directory \
  BUILD=build JOBS="${JOBS:-2}" "build/results/test.$test.verilator" >"$work/make.log" 2>&1
test_result=$work/src/build/results/test.$test.verilator
read -r status _ cause detail <"$test_result" 2>/dev/null
case ${status-}:${cause-} in
  passed:*)
    reason=$(reason_in "$waivers")
    if [[ -n $reason ]]; then
      verdict "known $name (waived) $label survives $test; waived: $reason"
    fi
    reason=$(reason_in "$unkilled")
    if [[ -n $reason ]]; then
      verdict "known $name (survived) $label survives $test; not killed yet: $reason"
    fi
    verdict "failed $name (survived) $label survives $test"
    ;;
  *:"(build)")
    verdict "failed $name (build) $label does not build, so the row is to be removed; log $work/build.log"
    ;;
  *:"(timeout)" | *:"(killed)")
    reason=$(reason_in "$unkilled")
    if [[ -n $reason ]]; then
      verdict "known $name $cause $label ran into the wall-clock or memory limit, which is no kill; not killed yet: $reason"
    fi
    verdict "failed $name $cause $label ran into the wall-clock or memory limit, which is no kill"
    ;;
  failed:* | known:*)
    verdict "passed $name (killed) $label by $test: $cause ${detail%%; log *}"
    ;;
  *)
    verdict "failed $name (missing) no verdict from $test, see $work/make.log and $work/test.log"
    ;;
esac
