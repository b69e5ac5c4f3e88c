#!/bin/sh
# Run every proof in this folder: dv/formal/run.sh [BUILD_FOLDER]
# A task passes only on a PASS status; FAIL, UNKNOWN, ERROR and time-outs fail.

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

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
