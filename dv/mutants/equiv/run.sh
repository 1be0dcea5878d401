#!/usr/bin/env bash
# Prove one mutant row equivalent to the design with eqy or SymbiYosys
#
# usage: run.sh ID JOB [SIZE]
#   JOB is an eqy job (.eqy) or a SymbiYosys job (.sby) beside this script,
#   with @ROOT@, @MUTATED@ and @SIZE@ filled in here. The proof runs in
#   build/equiv/ID, niced and on at most two cores. The exit status is the
#   prover's own, which is 0 only when every part of the job passed.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
id=$1
job=$here/$2
size=${3-}

row=$(grep -v '^#' "$here/../mutants.tsv" | awk -F'\t' -v id="$id" '$1 == id')
[[ -n $row ]] || { echo "no row $id in the table" >&2; exit 2; }
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"

work=$root/build/equiv/$id
rm -rf "$work"
mkdir -p "$work"
mutated=$work/$(basename "$file")

# Same placement rule as the mutant runs: the row's line, or the one line
# of the file with its old text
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
  }' "$root/$file" >"$mutated" || { echo "the line of $id is gone" >&2; exit 2; }
if cmp -s "$root/$file" "$mutated"; then
  echo "the row $id changed nothing" >&2
  exit 2
fi

kind=${job##*.}
sed -e "s|@ROOT@|$root|g" -e "s|@MUTATED@|$mutated|g" -e "s|@SIZE@|$size|g" "$job" >"$work/job.$kind"
cd "$work"
case $kind in
  eqy) nice eqy -j 2 -f job.eqy -d "$work/eqy" ;;
  sby) nice sby -j 2 -f --prefix "$work/sby" job.sby ;;
  *) echo "no prover for a .$kind job" >&2; exit 2 ;;
esac
