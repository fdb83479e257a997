#!/usr/bin/env bash
# Runs SymbiYosys tasks two at a time and fails unless every one passes.
# With no argument it runs every task of the .sby files in dv/formal but the
# *_full ones, with --full only those, and otherwise the named .sby files.
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-840}
mkdir -p "$build"

for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla btormc yosys-abc timeout; do
    if ! command -v "$tool" >/dev/null 2>&1; then
        echo "FAIL missing tool $tool"
        exit 1
    fi
done

# One line per task: sby file and task name
full=0
names=()
for arg in "$@"; do
    if [ "$arg" = "--full" ]; then
        full=1
    else
        names+=("$arg")
    fi
done

list=$build/tasks.txt
: > "$list"
for sby in "$here"/*.sby; do
    name=$(basename "$sby" .sby)
    if [ ${#names[@]} -gt 0 ]; then
        printf '%s\n' "${names[@]}" | grep -qx "$name" || continue
    elif [ $full -eq 1 ]; then
        case $name in *_full) ;; *) continue ;; esac
    else
        case $name in *_full) continue ;; esac
    fi
    tasks=$(sby --dumptasks "$sby") || { echo "FAIL $name cannot list its tasks"; exit 1; }
    if [ -z "$tasks" ]; then
        echo "FAIL $name has no tasks"
        exit 1
    fi
    for task in $tasks; do
        echo "$name $task" >> "$list"
    done
done
if [ ! -s "$list" ]; then
    echo "FAIL no task selected"
    exit 1
fi

# The longest tasks start first, so that two runners finish close together
first="lg_track_small lg_reduce_abort lg_fetch_port_abort lg_index_abort lg_assemble_abort lg_fetch_port lg_wrr_arb lg_regs_tables"
{
    for name in $first; do grep "^$name " "$list"; done
    grep -v -E "^($(echo $first | tr ' ' '|')) " "$list"
} > "$list.ordered" || true
mv "$list.ordered" "$list"

# A task passes only with a PASS file from sby. A time-out, an unknown
# result or a missing status is a failure.
run_one() {
    name=$1
    task=$2
    work=$build/${name}_$task
    rm -rf "$work"
    start=$(date +%s)
    (cd "$here" && timeout "$limit" sby -f -d "$work" "$name.sby" "$task" > "$build/${name}_$task.log" 2>&1)
    status=$?
    seconds=$(( $(date +%s) - start ))
    if [ -e "$work/PASS" ]; then
        echo "PASS $name $task ${seconds}s"
    else
        result=$(ls "$work" 2>/dev/null | grep -xE 'FAIL|UNKNOWN|ERROR|TIMEOUT' || true)
        [ $status -eq 124 ] && result=TIMEOUT
        echo "FAIL $name $task ${result:-no status} ${seconds}s (log $build/${name}_$task.log)"
    fi
}
export -f run_one
export here build limit

begin=$(date +%s)
xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"' < "$list" | tee "$build/results.txt"

expected=$(wc -l < "$list")
passed=$(grep -c '^PASS' "$build/results.txt")
failed=$(( expected - passed ))
echo "$passed passed, $failed failed, $expected tasks in $(( $(date +%s) - begin ))s"
[ "$failed" -eq 0 ]
