#!/usr/bin/env bash
# Synthesizes and times the whole engine, or each module named.
#
# With no arguments the engine is synthesized unit by unit: each of the
# twelve units is one flow run of its own (SYNTH_JOBS of them at a time),
# lg_top's own logic is one more run with the units as black boxes, and
# the thirteen netlists are then linked into one design and timed whole in
# OpenROAD, so paths between units are timed as they are on the chip. No
# optimization crosses a unit boundary. SYNTH_ONLY limits the runs to the
# modules it names and reuses the other netlists. With arguments, each
# module named is synthesized whole and timed alone.
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
platform="$FLOW_HOME/platforms/asap7"

# The units of lg_top, largest first so that the long runs start first
whole_units="lg_cache lg_update lg_track lg_reduce lg_assemble lg_fetch lg_output lg_index lg_queue lg_convert lg_reconf lg_regs"

# Instance names inside each design, for one path group a unit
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

# lg_reduce keeps its lanes as modules of their own, because ABC on the
# flat unit was stopped by the kernel at 8 to 11 GB, twice
flow_flags_of() {
    case "$1" in
        lg_reduce) echo "SYNTH_HIERARCHICAL=1" ;;
    esac
}

# Runs the flow's Yosys synthesis of one module into build/pnr/<module>
synth_one() {
    local top=$1
    shift
    local dir="$root/build/pnr/$top"
    local target="$dir/results/asap7/$top/base/1_2_yosys.v"
    rm -f "$target"
    FLOW_TARGET="$target" bash "$root/syn/run_pnr.sh" "$top" $(flow_flags_of "$top") "$@"
}

# Prints the netlist that synthesis left for a module, or fails
netlist_of() {
    local results="$root/build/pnr/$1/results/asap7/$1/base"
    local netlist="$results/1_2_yosys.v"
    [ -s "$netlist" ] || netlist="$results/1_synth.v"
    [ -s "$netlist" ] || { echo "no synthesized netlist in $results" >&2; return 1; }
    echo "$netlist"
}

# Slow-corner Liberty of the cells and the macros that the flow used
libs=""
for lib in "$platform"/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib* \
           "$platform"/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib \
           "$platform"/lib/NLDM/fakeregfile_128x64.lib "$platform"/lib/NLDM/fakeram7_256x256.lib; do
    libs="$libs $lib"
done
lefs="$platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
lefs="$lefs $platform/lef/fakeregfile_128x64.lef $platform/lef/fakeram7_256x256.lef"

# Cells, flip-flops, cell area and macros from one netlist's synthesis
# statistics, or a failure. A hierarchical netlist's totals follow its
# design hierarchy line.
stat_totals() {
    local stat=$1
    [ -s "$stat" ] || { echo "no synthesis statistics at $stat" >&2; return 1; }
    awk '
        /=== design hierarchy ===/ { cells = 0; flops = 0; macros = 0 }
        /cells$/ && !cells { cells = $1 }
        /Number of cells:/ && !cells { cells = $NF }
        $NF ~ /^(DFF|SDF|ASYNC_DFF|DHL|DLL)/ { flops += $1 }
        $NF ~ /^fake(ram|regfile)/ { macros += $1 }
        /Chip area for (top )?module/ { area = $NF }
        END {
            if (!cells || !area) { exit 1 }
            print cells, flops + 0, area, macros + 0
        }' "$stat" || { echo "cell count or area missing in $stat" >&2; return 1; }
}

# Times the netlists given (the first holds the top) and writes the summary
time_design() {
    local top=$1 dir=$2 netlists=$3 stats=$4 boxes=${5:-0}
    local report="$dir/timing_report.txt"
    rm -f "$report" "$dir/summary.txt"
    LG_NETLIST="$netlists" LG_TOP="$top" LG_SDC="$root/syn/lg.sdc" LG_LEFS="$lefs" LG_LIBS="$libs" \
        LG_UNITS="$(units_of "$top")" LG_REPORT="$report" LG_BUFFER=1 \
        LG_MAX_ENDPOINTS="${LG_MAX_ENDPOINTS:-100000}" \
        LG_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7*" \
        openroad -no_init -exit "$root/syn/synth_timing.tcl" > "$dir/timing.log" 2>&1 \
        || { echo "timing failed for $top, see $dir/timing.log"; return 1; }
    grep -q "^end of report" "$report" || { echo "timing report of $top is incomplete"; return 1; }

    # Cells and area summed over the synthesis statistics of every netlist
    local cells=0 area=0 macros=0 stat netlist totals c a
    for stat in $stats; do
        totals=$(stat_totals "$stat") || return 1
        read -r c _ a _ <<<"$totals"
        cells=$((cells + c))
        area=$(python3 -c "print($area + $a)")
    done
    # Units linked from their own netlists are counted there, not as cells
    cells=$((cells - boxes))
    for netlist in $netlists; do
        macros=$((macros + $(grep -cE '^\s*fake(regfile|ram)[0-9a-z_]+ ' "$netlist" || true)))
    done
    {
        echo "$top: $cells cells, $area um^2 of cells and macros, $macros macros"
        grep -E '^(unit|group|reset|buffered|wires)' "$report"
        grep -E '^(wns|tns)' "$report"
    } | tee "$dir/summary.txt"
    echo "timing paths in $report"
}

# Port bits of a module's own section of the synthesis statistics
stat_ports() {
    awk -v module="$2" '
        /^=== / { section = $2 }
        section == module && /port bits$/ { print $1; found = 1; exit }
        END { if (!found) exit 1 }' "$1" || { echo "no port bits of $2 in $1" >&2; return 1; }
}

# Cells, flip-flops, cell area and macros of each unit's own netlist, from
# its synthesis statistics, and its input and output bits from the port
# table of the elaborated RTL. lg_top's cells leave out the units, which
# are black boxes in its run.
unit_table() {
    local port_table=$1
    shift
    local unit stat totals cells flops area macros bits inputs outputs netlist_bits
    printf '%-12s %9s %9s %12s %7s %9s %9s\n' unit cells flops area_um2 macros in_bits out_bits
    for unit in "$@"; do
        stat="$root/build/pnr/$unit/reports/asap7/$unit/base/synth_stat.txt"
        totals=$(stat_totals "$stat") || return 1
        read -r cells flops area macros <<<"$totals"
        [ "$unit" != lg_top ] || cells=$((cells - $(echo $whole_units | wc -w)))

        # A netlist reused through SYNTH_ONLY can be older than the RTL
        bits=$(awk -v unit="$unit" '$1 == unit { print $2, $3 }' "$port_table")
        [ -n "$bits" ] || { echo "no port bits of $unit in $port_table" >&2; return 1; }
        read -r inputs outputs <<<"$bits"
        netlist_bits=$(stat_ports "$stat" "$unit") || return 1
        if [ "$netlist_bits" -ne $((inputs + outputs)) ]; then
            echo "$unit has $netlist_bits port bits in its netlist and $((inputs + outputs)) in the RTL" >&2
            return 1
        fi

        printf '%-12s %9d %9d %12.0f %7d %9d %9d\n' "$unit" "$cells" "$flops" "$area" "$macros" "$inputs" "$outputs"
    done
}

if [ $# -eq 0 ]; then
    # Whole engine, unit by unit. The port bits come first, so RTL that does
    # not elaborate stops the run before hours of synthesis.
    dir="$root/build/pnr/whole"
    mkdir -p "$dir"
    LG_ROOT="$root" bash "$root/syn/port_bits.sh" "$dir/port_bits.txt" $whole_units lg_top >/dev/null

    jobs="${SYNTH_JOBS:-4}"
    export NUM_CORES="${NUM_CORES:-2}"
    # Each run leaves its exit status in a file, because bash may forget
    # the status of a job that "jobs" has already reported as done, and
    # "wait" on its process then fails although the run passed
    names=()
    rm -f "$dir"/status_*
    run_bg() {
        local name=$1
        shift
        while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
            sleep 10
        done
        echo "synthesis of $name started $(date -u +%H:%M:%S)"
        ( status=0; "$@" || status=$?; echo "$status" > "$dir/status_$name" ) &
        names+=("$name")
    }
    # SYNTH_ONLY names the runs to make again; the others' netlists are reused
    only=" ${SYNTH_ONLY-$whole_units lg_top} "
    for unit in $whole_units; do
        case "$only" in *" $unit "*) run_bg "$unit" synth_one "$unit" ;; esac
    done
    # lg_top's own logic, with every unit a black box
    case "$only" in *" lg_top "*) run_bg lg_top synth_one lg_top "SYNTH_BLACKBOXES=$whole_units" ;; esac
    wait
    failed=0
    for name in "${names[@]}"; do
        if [ "$(cat "$dir/status_$name" 2>/dev/null)" = 0 ]; then
            echo "synthesis of $name finished"
        else
            echo "synthesis of $name failed"
            failed=1
        fi
    done
    [ "$failed" -eq 0 ] || exit 1

    # OpenROAD's Verilog reader takes no parameter values on an instance,
    # and the units' netlists have none, so the values are dropped
    python3 - "$(netlist_of lg_top)" "$dir/lg_top.v" <<'PY'
import re
import sys
text = open(sys.argv[1]).read()
text, count = re.subn(r'(\n\s*lg_\w+)\s*#\((?:[^()]|\([^()]*\))*\)', r'\1', text)
open(sys.argv[2], 'w').write(text)
PY
    netlists="$dir/lg_top.v"
    stats="$root/build/pnr/lg_top/reports/asap7/lg_top/base/synth_stat.txt"
    for unit in $whole_units; do
        netlists="$netlists $(netlist_of "$unit")"
        stats="$stats $root/build/pnr/$unit/reports/asap7/$unit/base/synth_stat.txt"
    done
    LG_MAX_ENDPOINTS="${LG_MAX_ENDPOINTS:-10000}" \
        time_design lg_top "$dir" "$netlists" "$stats" "$(echo $whole_units | wc -w)"
    unit_table "$dir/port_bits.txt" $whole_units lg_top | tee "$dir/units.txt"
else
    for top in "$@"; do
        synth_one "$top"
        dir="$root/build/pnr/$top"
        time_design "$top" "$dir" "$(netlist_of "$top")" \
            "$dir/reports/asap7/$top/base/synth_stat.txt"
    done
fi
