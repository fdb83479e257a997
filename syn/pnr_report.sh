#!/usr/bin/env bash
# Layout summary of each module from its flow run in build/pnr/<module>
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
    read -r -a units <<<"$(grep -v '^#' "$root/syn/pnr_units.txt" | awk '{$1 = ""; print}' | tr '\n' ' ')"
fi
[ ${#units[@]} -gt 0 ] || { echo "no module listed in syn/pnr_units.txt"; exit 1; }

status=0
printf '%-16s %8s %10s %6s %5s %9s %-40s\n' unit cells area_um2 util drc unrouted "slack_ps (setup/hold per corner)"
for unit in "${units[@]}"; do
    if [[ $unit == !* ]]; then
        echo "${unit#!}: not laid out (too large at the sizes of lg_defines.vh)"
        status=1
        continue
    fi
    dir="$root/build/pnr/$unit"
    reports="$dir/reports/asap7/$unit/base"
    results="$dir/results/asap7/$unit/base"
    drc="$reports/5_route_drc.rpt"
    if [ ! -s "$results/6_final.odb" ] || [ ! -f "$drc" ]; then
        echo "$unit: no finished layout (6_final.odb or 5_route_drc.rpt missing)"
        status=1
        continue
    fi
    out=$(cd "$dir" && make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
        UNIT="$unit" LG_ROOT="$root" WORK_HOME="$dir" NUM_CORES="${NUM_CORES:-$(nproc)}" RUN_SCRIPT="$root/syn/pnr_report.tcl" \
        RUN_LOG_NAME_STEM=lg_summary run 2>&1) || { echo "$unit: summary run failed"; status=1; continue; }
    grep -q '^summary end' <<<"$out" || { echo "$unit: summary incomplete"; status=1; continue; }
    cells=$(awk '/^summary cells/ {print $3}' <<<"$out")
    area=$(sed -n 's/^Design area \([0-9.]*\) um^2 \([0-9.]*\)% utilization.*/\1/p' <<<"$out")
    util=$(sed -n 's/^Design area \([0-9.]*\) um^2 \([0-9.]*\)% utilization.*/\2/p' <<<"$out")
    unrouted=$(awk '/^summary unrouted/ {print $3}' <<<"$out")
    slacks=$(awk '/^summary (setup|hold)/ {printf "%s %s %s  ", $2, $3, $4}' <<<"$out")
    violations=$(grep -c '^violation type' "$drc" || true)
    corners=$(awk '/^summary (setup|hold)/ {print $2, $3}' <<<"$out" | sort -u | tr '\n' ' ')
    if [ -z "$cells" ] || [ -z "$area" ] || [ -z "$util" ] || [ -z "$unrouted" ] ||
        [ "$corners" != "hold BC hold WC setup BC setup WC " ]; then
        echo "$unit: a summary field is missing"
        status=1
        continue
    fi
    printf '%-16s %8s %10s %5s%% %5s %9s %s\n' "$unit" "$cells" "$area" "$util" "$violations" "$unrouted" "$slacks"
    if [ "$violations" -ne 0 ] || [ "$unrouted" -ne 0 ] || grep -qE '(setup|hold) [A-Z]+ -' <<<"$slacks"; then
        status=1
    fi
done
exit $status
