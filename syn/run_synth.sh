#!/usr/bin/env bash
# Synthesizes the whole engine (or the units named) and times the netlist
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
platform="$FLOW_HOME/platforms/asap7"
tops=("${@:-lg_top}")

# Instance names of the units in lg_top; a unit's own run groups by its
# submodules instead
units_of() {
    case "$1" in
        lg_top) echo "u_regs u_reconf u_queue u_index u_track u_fetch u_assemble u_convert" \
                     "u_reduce u_output g_cache.u_cache g_update.u_update" ;;
        lg_track) echo "u_entries u_walk u_ring" ;;
        lg_update) echo "u_ctl u_data" ;;
        lg_cache) echo "u_fill u_data u_miss_fifo u_bypass_fifo" ;;
        *) echo "${UNITS:-}" ;;
    esac
}

for top in "${tops[@]}"; do
    FLOW_TARGET=synth bash "$root/syn/run_pnr.sh" "$top"
    dir="$root/build/pnr/$top"
    results="$dir/results/asap7/$top/base"
    netlist="$results/1_synth.v"
    [ -s "$netlist" ] || netlist="$results/1_2_yosys.v"
    [ -s "$netlist" ] || { echo "no synthesized netlist in $results"; exit 1; }
    stat="$dir/reports/asap7/$top/base/synth_stat.txt"
    [ -s "$stat" ] || { echo "no synthesis statistics at $stat"; exit 1; }

    # Slow-corner Liberty of the cells and the macros that the flow used
    libs=""
    for lib in "$platform"/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib* \
               "$platform"/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib \
               "$platform"/lib/NLDM/fakeregfile_128x64.lib "$platform"/lib/NLDM/fakeram7_256x256.lib; do
        libs="$libs $lib"
    done
    lefs="$platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
    lefs="$lefs $platform/lef/fakeregfile_128x64.lef $platform/lef/fakeram7_256x256.lef"

    report="$dir/timing_report.txt"
    rm -f "$report"
    LG_NETLIST="$netlist" LG_TOP="$top" LG_SDC="$root/syn/lg.sdc" LG_LEFS="$lefs" LG_LIBS="$libs" \
        LG_UNITS="$(units_of "$top")" LG_REPORT="$report" LG_BUFFER=1 \
        LG_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7*" \
        openroad -no_init -exit "$root/syn/synth_timing.tcl" > "$dir/timing.log" 2>&1 \
        || { echo "timing failed for $top, see $dir/timing.log"; exit 1; }
    grep -q "^end of report" "$report" || { echo "timing report of $top is incomplete"; exit 1; }

    # Summary: cells, area and macros from Yosys, slack per unit from OpenROAD
    cells=$(awk '/cells$/ && !done {print $1; done=1} /Number of cells:/ && !done {print $NF; done=1}' "$stat")
    area=$(awk '/Chip area for (top )?module/ {print $NF}' "$stat" | tail -1)
    macros=$(grep -cE '^\s*fake(regfile|ram)[0-9a-z_]+ ' "$netlist" || true)
    [ -n "$cells" ] && [ -n "$area" ] || { echo "cell count or area missing in $stat"; exit 1; }
    {
        echo "$top: $cells cells, $area um^2 of cells and macros, $macros macros"
        grep -E '^(group|buffered|wires)' "$report"
        grep -E '^(wns|tns)' "$report"
    } | tee "$dir/summary.txt"
    echo "timing paths in $report"
done
