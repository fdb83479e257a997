#!/bin/bash
# Build and run the tracker protocol models; exits non-zero on any failure.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD:-$root/build}/model
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
status=0

# name, source, constant overrides, expected result (pass or fail)
runs=(
    "msg_update_abort|track_msg.m|UPDATES=2 ABORTS=1 ERRORS=0 HOSTWRITES=0 LANE1_ISSUES=1|pass"
    "msg_error_host|track_msg.m|UPDATES=1 ABORTS=0 ERRORS=1 HOSTWRITES=1 LANE1_ISSUES=1|pass"
    "msg_error_abort|track_msg.m|UPDATES=1 ABORTS=1 ERRORS=1 HOSTWRITES=0 LANE1_ISSUES=1|pass"
    "pipe|track_pipe.m|LOOKUPS=3|pass"
    "pipe_history1|track_pipe.m|LOOKUPS=3 HISTORY=1|fail"
    "pipe_no_recheck|track_pipe.m|LOOKUPS=3 RECHECK=false|fail"
)

build() {
    local name=$1 src=$2 consts=$3
    local model="$out/$name.m"
    cp "$root/dv/model/$src" "$model"
    for c in $consts; do
        sed -i "s/^  ${c%%=*}: [^;]*;/  ${c%%=*}: ${c#*=};/" "$model"
    done
    rumur --deadlock-detection stuck --threads 1 "$model" -o "$out/$name.c" > "$out/$name.rumur.log" 2>&1 &&
        cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
}

# Start each run once a job slot is free
pids=()
for run in "${runs[@]}"; do
    IFS='|' read -r name src consts expect <<< "$run"
    rm -f "$out/$name.status"
    if ! build "$name" "$src" "$consts"; then
        echo "FAIL $name: does not build (see $out/$name.rumur.log)"
        status=1
        continue
    fi
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
        wait -n
    done
    ( start=$SECONDS
      "$out/$name" > "$out/$name.log" 2>&1
      rc=$?
      echo "$rc $((SECONDS - start))" > "$out/$name.status" ) &
    pids+=("$name|$expect")
done
wait

for entry in "${pids[@]}"; do
    IFS='|' read -r name expect <<< "$entry"
    rc=1
    seconds=?
    [ -e "$out/$name.status" ] && read -r rc seconds < "$out/$name.status"
    states=$(grep -o '[0-9]* states' "$out/$name.log" | tail -1)
    if [ "$expect" = pass ] && [ "$rc" -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
        echo "PASS $name ($states, ${seconds} s)"
    elif [ "$expect" = fail ] && grep -q "error trace" "$out/$name.log"; then
        echo "PASS $name finds: $(grep -m1 -A2 'error trace for' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//') (${seconds} s)"
    else
        echo "FAIL $name (log $out/$name.log)"
        status=1
    fi
done

exit $status
