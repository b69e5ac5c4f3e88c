#!/bin/sh
# Run every proof in this folder: dv/formal/run.sh [BUILD_FOLDER]
# A task passes only on a PASS status; FAIL, UNKNOWN, ERROR and time-outs fail.
# Each row of controls.tsv puts a fault into a copy of the RTL, and the task it
# names must then end in FAIL.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/formal}
mkdir -p "$build"
build=$(cd "$build" && pwd)
limit=${FORMAL_TIMEOUT:-300}

if ! command -v sby > /dev/null 2>&1; then
  echo "FAIL sby not found"
  echo "0 passed, 1 failed"
  exit 1
fi

passed=0
failed=0
cd "$here" || exit 1

# One task per run, in sequence, so each solver has a core to itself
for proof in *.sby; do
  name=${proof%.sby}
  tasks=$(sby --dumptasks "$proof") || tasks=""
  if [ -z "$tasks" ]; then
    failed=$((failed + 1))
    echo "FAIL $name: no tasks"
    continue
  fi

  for task in $tasks; do
    folder="$build/${name}_$task"
    log="$folder.log"
    rm -rf "$folder"
    timeout "$limit" sby -f --prefix "$build/$name" "$proof" "$task" > "$log" 2>&1
    code=$?
    status=NONE
    if [ -f "$folder/status" ]; then
      status=$(cut -d ' ' -f 1 "$folder/status")
    fi
    if [ "$status" = PASS ] && [ "$code" -eq 0 ]; then
      passed=$((passed + 1))
      echo "PASS $name $task"
    else
      failed=$((failed + 1))
      echo "FAIL $name $task: $status (exit $code), see $log"
    fi
  done
done

# Controls: the fault goes on the line holding the old text nearest the given
# line, with that line's indent
put_fault() {
  FAULT_LINE=$2 FAULT_OLD=$3 FAULT_NEW=$4 awk '
    { text[NR] = $0; stripped = $0; gsub(/^[ \t]+|[ \t]+$/, "", stripped)
      if (stripped == ENVIRON["FAULT_OLD"]) {
        distance = NR - ENVIRON["FAULT_LINE"]; if (distance < 0) distance = -distance
        if (!found || distance < best) { best = distance; pick = NR; tie = 0; found = 1 }
        else if (distance == best) tie = 1
      } }
    END {
      if (!found || tie) exit 2
      for (number = 1; number <= NR; number++) {
        if (number == pick) { match(text[number], /^[ \t]*/)
          print substr(text[number], 1, RLENGTH) ENVIRON["FAULT_NEW"] }
        else print text[number]
      } }' "$1" > "$1.fault" && mv "$1.fault" "$1"
}

tab=$(printf '\t')
while IFS="$tab" read -r proof task file line old new; do
  case "$proof" in '#'* | proof | '') continue ;; esac
  copy="$build/controls/${proof}_$task"
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -R "$here/../../rtl" "$copy/rtl"
  cp -R "$here" "$copy/dv/formal"
  if ! put_fault "$copy/$file" "$line" "$old" "$new"; then
    failed=$((failed + 1))
    echo "FAIL control $proof $task: $file no longer holds its old text once"
    continue
  fi
  log="$copy.log"
  (cd "$copy/dv/formal" && timeout "$limit" sby -f --prefix "$copy/run" "$proof.sby" "$task") < /dev/null > "$log" 2>&1
  status=NONE
  if [ -f "$copy/run_$task/status" ]; then
    status=$(cut -d ' ' -f 1 "$copy/run_$task/status")
  fi
  if [ "$status" = FAIL ]; then
    passed=$((passed + 1))
    echo "PASS control $proof $task: fails with its fault"
  else
    failed=$((failed + 1))
    echo "FAIL control $proof $task: $status with its fault, see $log"
  fi
done < "$here/controls.tsv"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
