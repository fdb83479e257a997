#!/usr/bin/env bash
# Runs the OpenROAD flow on one module named, with any flow variables given
# after it (NAME=value), or on every module of syn/pnr_units.txt in order
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
extra=()
if [ $# -gt 0 ]; then
    modules=("$1")
    shift
    extra=("$@")
else
    read -r -a modules <<<"$(grep -v '^#' "$root/syn/pnr_units.txt" | awk '{$1 = ""; print}' | tr '\n' ' ')"
    [ ${#modules[@]} -gt 0 ] || { echo "no module listed in syn/pnr_units.txt"; exit 1; }
fi

# A failed run does not stop the others, but fails the script
failed=()
for module in "${modules[@]}"; do
    if [[ $module == !* ]]; then
        echo "not laid out: ${module#!} (too large at the sizes of lg_defines.vh)"
        failed+=("${module#!}")
        continue
    fi
    dir="$root/build/pnr/$module"
    mkdir -p "$dir"

    # Every file of the default build; the flow keeps what the top needs
    grep -v '^[+-]' "$root/rtl/lg_common.f" | sed "s|^|$root/|" > "$dir/files.txt"
    grep -h '^rtl/' "$root/rtl/lg_core.f" "$root/rtl/lg_default.f" | sed "s|^|$root/|" >> "$dir/files.txt"

    start=$SECONDS
    if (cd "$dir" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
        UNIT="$module" LG_ROOT="$root" NUM_CORES="${NUM_CORES:-$(nproc)}" WORK_HOME="$dir" "${extra[@]}" ${FLOW_TARGET:-} \
        > "$dir/flow.log" 2>&1); then
        echo "flow finished for $module after $((SECONDS - start)) s"
    else
        echo "flow failed for $module after $((SECONDS - start)) s, see $dir/flow.log"
        failed+=("$module")
    fi
done
[ ${#failed[@]} -eq 0 ] || { echo "failed: ${failed[*]}"; exit 1; }
