#!/usr/bin/env bash
# Runs every SymbiYosys task in dv/formal but the unfinished ones below, two at
# a time, and fails unless each one passes. Work folders go to build/formal.
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-840}
mkdir -p "$build"

# Proofs that do not finish yet. They are not run, and they are listed as
# skipped so that no count hides them.
unfinished="lg_fetch_port:small_unbounded lg_fetch_port:abort lg_fetch_port:abort_cover lg_track:cover"

# One line per task: sby file and task name
list=$build/tasks.txt
: > "$list"
: > "$build/skipped.txt"
for sby in "$here"/*.sby; do
    name=$(basename "$sby" .sby)
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$name"; then
        continue
    fi
    for task in $(sby --dumptasks "$sby"); do
        if printf '%s\n' $unfinished | grep -qx "$name:$task"; then
            echo "SKIP $name $task (unfinished proof, see the verification plan)" >> "$build/skipped.txt"
            continue
        fi
        echo "$name $task" >> "$list"
    done
done

run_one() {
    name=$1
    task=$2
    work=$build/${name}_$task
    rm -rf "$work"
    (cd "$here" && timeout "$limit" sby -f -d "$work" "$name.sby" "$task" > "$build/${name}_$task.log" 2>&1)
    if [ -e "$work/PASS" ]; then
        echo "PASS $name $task"
    else
        result=$(ls "$work" 2>/dev/null | grep -xE 'FAIL|UNKNOWN|ERROR|TIMEOUT' || true)
        echo "FAIL $name $task ${result:-TIMEOUT} (log $build/${name}_$task.log)"
    fi
}
export -f run_one
export here build limit

xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"' < "$list" | tee "$build/results.txt"

cat "$build/skipped.txt"
passed=$(grep -c '^PASS' "$build/results.txt")
failed=$(grep -c '^FAIL' "$build/results.txt")
skipped=$(grep -c '^SKIP' "$build/skipped.txt")
echo "$passed passed, $failed failed, $skipped skipped"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
