#!/usr/bin/env bash
# Gate-level runs in Icarus: run.sh reset | case [NAME [SEED]]
set -euo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
mode=${1:?usage: run.sh reset or run.sh case [name [seed]]}
netlist_dir="$(cd "${NETLIST_DIR:-$root/build/pnr}" && pwd)"
out="$root/build/gate"
units="lg_cache lg_update lg_track lg_reduce lg_assemble lg_fetch lg_output lg_index lg_queue lg_convert lg_reconf lg_regs"

# Netlist that synthesis left for a module, or a failure
netlist_of() {
    local base="$netlist_dir/$1/results/asap7/$1/base"
    local netlist="$base/1_2_yosys.v"
    [ -s "$netlist" ] || netlist="$base/1_synth.v"
    [ -s "$netlist" ] || { echo "no synthesized netlist of $1 in $base" >&2; return 1; }
    echo "$netlist"
}

# Cell models from the functions in the Liberty files the flow maps to. Most
# cells become primitives (cell_udps.py), and Yosys writes modules of the rest.
lib="$FLOW_HOME/platforms/asap7/lib/NLDM"
liberty="$lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
    $lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
    $lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
cells="$out/cells/asap7_cells.v"
mkdir -p "$out/cells"
if [ ! -s "$cells" ]; then
    yosys -q -l "$out/cells/yosys.log" -p "read_liberty -ignore_miss_func $(echo $liberty); opt_clean -purge; write_verilog -noattr $cells.tmp"
    mv "$cells.tmp" "$cells"
fi
macros="$root/dv/gate/fakeram7_256x256.v $root/dv/gate/fakeregfile_128x64.v"

# GATE_UNIT names one unit's netlist. GATE_RTL=1 reads the RTL with the RAM
# macros in place of a netlist, to try the testbench and the macro models.
if [ -n "${GATE_RTL:-}" ]; then
    top=lg_top
    grep -v '^[+-]' "$root/rtl/lg_common.f" | sed "s|^|$root/|" > "$out/rtl_files.txt"
    grep -h '^rtl/' "$root/rtl/lg_core.f" "$root/rtl/lg_default.f" | sed "s|^|$root/|" >> "$out/rtl_files.txt"
    netlists="-I $root/rtl -DLG_USE_MACROS -c $out/rtl_files.txt"
elif [ -n "${GATE_UNIT:-}" ]; then
    top=$GATE_UNIT
    netlists=$(netlist_of "$GATE_UNIT")
    bench_options=""
else
    top=lg_top
    [ -s "$netlist_dir/whole/lg_top.v" ] || { echo "no linked top netlist at $netlist_dir/whole/lg_top.v"; exit 1; }
    netlists="$netlist_dir/whole/lg_top.v"
    for unit in $units; do
        netlists="$netlists $(netlist_of "$unit")"
    done
    bench_options="--x-data --low-in-reset"
fi
dir="$out/$top${GATE_RTL:+_rtl}"
mkdir -p "$dir"
first_netlist=$(echo $netlists | cut -d' ' -f1)
if [ -z "${GATE_RTL:-}" ]; then
    python3 "$root/dv/gate/cell_udps.py" $(printf -- '--liberty %s ' $liberty) \
        "$dir/cell_udps.v" "$dir/netlist.v" $netlists
    netlists="$dir/cell_udps.v $dir/netlist.v"
fi

# The whole engine needs several GB in Icarus, so memory is capped
ulimit -v "${GATE_MEMORY_KB:-8000000}"

# Runs a command under nice with its time and peak memory in the log
measured() {
    local log=$1
    shift
    /usr/bin/time -f "elapsed %e s, peak memory %M KB" -a -o "$log" nice -n 5 "$@"
}

case "$mode" in
    reset)
        python3 "$root/dv/gate/reset_bench.py" $bench_options "$first_netlist" "$top" "$dir/tb_gate_reset.v"
        rm -f "$dir/reset.log"
        measured "$dir/reset.log" iverilog -g2005 -o "$dir/reset.vvp" -s tb_gate_reset \
            "$cells" $macros $netlists "$dir/tb_gate_reset.v" >> "$dir/reset.log" 2>&1 \
            || { cat "$dir/reset.log"; echo "compile of the $top netlist failed"; exit 1; }
        measured "$dir/reset.log" vvp -n "$dir/reset.vvp" >> "$dir/reset.log" 2>&1 || true
        cat "$dir/reset.log"
        grep -q "^PASS" "$dir/reset.log" && ! grep -q "^FAIL" "$dir/reset.log"
        ;;
    case)
        [ "$top" = lg_top ] || { echo "a case runs on the whole engine only"; exit 1; }
        name=${2:-gate_gather_update}
        seed=${3:-1}
        work="$dir/${name}_s$seed"
        mkdir -p "$work"
        rm -f "$work/dump.txt" "$work/sim.log" "$work/check.log"
        LG_BUILD=default python3 "$root/dv/tests/gen_case.py" "$name" "$seed" "$work"
        measured "$work/sim.log" iverilog -g2005-sv -o "$dir/case.vvp" -s tb_gate_case \
            "$cells" $macros $netlists "$root/dv/gate/tb_gate_case.v" >> "$work/sim.log" 2>&1 \
            || { cat "$work/sim.log"; echo "compile of the $top netlist failed"; exit 1; }
        (cd "$work" && measured "$work/sim.log" vvp -n "$dir/case.vvp" "+case=$work" \
            "+max_cycles=${GATE_MAX_CYCLES:-200000}" >> "$work/sim.log" 2>&1) || true
        grep -E "ERROR|elapsed" "$work/sim.log" || true
        python3 "$root/dv/tests/check.py" "$work" | tee "$work/check.log"
        ;;
    *)
        echo "unknown mode $mode"
        exit 1
        ;;
esac
