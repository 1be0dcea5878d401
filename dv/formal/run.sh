#!/usr/bin/env bash
# Run one proof and print its outcome: a proof passes only when the prover
# says PASS, and an unknown outcome, an error or a time-out is a failure.
#
# usage: run.sh FOLDER NAME [TASK]
set -uo pipefail

folder=$1
name=$2
task=${3-}
work=$folder/$name${task:+_$task}
config=dv/formal/$name.sby

[[ -f $config ]] || { echo "no proof $config"; exit 1; }
command -v sby >/dev/null || { echo "sby not found"; exit 1; }
mkdir -p "$folder"

sby -f -d "$work" "$config" $task
status=$(awk '{print $1}' "$work/status" 2>/dev/null)
# An option of the task's own, as "task: depth 16", stands before the common one
option() {
  local value
  value=$(sed -n "s/^${task:-[.]}: *$1 *//p" "$config")
  [[ -n $value ]] || value=$(sed -n "s/^$1 *//p" "$config")
  echo "$value"
}
mode=$(option mode)
depth=$(option depth)
case $mode in
  prove) kind="unbounded proof" ;;
  bmc) kind="bounded proof to depth ${depth:-20}" ;;
  *) kind="check of mode $mode" ;;
esac

seconds=$(sed -n 's/.*Elapsed clock time \[H:MM:SS (secs)\]: .*(\([0-9]*\))$/\1/p' "$work/logfile.txt" | tail -1)
echo "MEASURED formal $name${task:+ $task}: ${status:-no status}, $kind, ${seconds:-?} s"
[[ $status == PASS* ]]
