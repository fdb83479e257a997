#!/usr/bin/env bash
# Runs the OpenROAD flow on one unit named, with any flow variables given
# after it (NAME=value), or on each of the arithmetic units
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
units=(lg_fp_add lg_fp_mul)
extra=()
if [ $# -gt 0 ]; then
    units=("$1")
    shift
    extra=("$@")
fi
for unit in "${units[@]}"; do
    dir="$root/build/pnr/$unit"
    mkdir -p "$dir"
    # Every file of the default build; the flow keeps what the top needs
    grep -v '^[+-]' "$root/rtl/lg_common.f" | sed "s|^|$root/|" > "$dir/files.txt"
    grep -h '^rtl/' "$root/rtl/lg_core.f" "$root/rtl/lg_default.f" | sed "s|^|$root/|" >> "$dir/files.txt"
    (cd "$dir" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
        UNIT="$unit" LG_ROOT="$root" NUM_CORES="${NUM_CORES:-$(nproc)}" WORK_HOME="$dir" "${extra[@]}" ${FLOW_TARGET:-} \
        > "$dir/flow.log" 2>&1) || { echo "flow failed for $unit, see $dir/flow.log"; exit 1; }
    echo "flow finished for $unit"
done
