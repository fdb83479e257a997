#!/usr/bin/env bash
# Gate-level runs in Icarus: run.sh reset | case [NAME [SEED]]
#
# By default the whole engine is read from NETLIST_DIR as make synth leaves
# it. GATE_UNIT=<unit> checks that unit's netlist alone from reset.
# GATE_MIX="<units>" reads lg_top and the other units as RTL and the units
# named from their netlists, which needs far less memory than the whole
# netlist. GATE_RTL=1 reads the RTL with the RAM macros in place, to try the
# testbench and the macro models. GATE_OUT names the folder for the builds
# and logs (build/gate).
#
# The reset check also lists every netlist flop still X at the end of reset
# by RTL register (flop_check.py), and fails on a register that has a reset
# in the RTL unless its next state in reset is one known value for either
# value of the flop.
set -euo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
mode=${1:?usage: run.sh reset or run.sh case [name [seed]]}
netlist_dir="$(cd "${NETLIST_DIR:-$root/build/pnr}" && pwd)"
out="${GATE_OUT:-$root/build/gate}"
units="lg_cache lg_update lg_track lg_reduce lg_assemble lg_fetch lg_output lg_index lg_queue lg_convert lg_reconf lg_regs"

# Netlist that synthesis left for a module, or a failure. lg_top's own
# netlist passes parameters to its unit instances that the unit RTL keeps as
# localparams, so lg_top is read from the linked netlist, which has none.
netlist_of() {
    [ "$1" != lg_top ] || [ ! -s "$netlist_dir/whole/lg_top.v" ] || { echo "$netlist_dir/whole/lg_top.v"; return; }
    local base="$netlist_dir/$1/results/asap7/$1/base"
    local netlist="$base/1_2_yosys.v"
    [ -s "$netlist" ] || netlist="$base/1_synth.v"
    [ -s "$netlist" ] || { echo "no synthesized netlist of $1 in $base" >&2; return 1; }
    echo "$netlist"
}

# Cell models from the functions in the Liberty files the flow maps to. Most
# cells become primitives (cell_udps.py), and Yosys writes modules of the rest.
# GATE_CELLS=platform reads the PDK's own gate-level cell models instead. Those
# build each cell from and/or primitives, so a mux with an unknown select and
# equal data gives X, and a run with them is a stricter cross-check.
cell_models=${GATE_CELLS:-liberty}
case "$cell_models" in
    liberty | platform) ;;
    *)
        echo "GATE_CELLS must be liberty or platform"
        exit 1
        ;;
esac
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

# RTL of the default build, less the units given
rtl_list() {
    local file=$1
    shift
    grep -v '^[+-]' "$root/rtl/lg_common.f" | sed "s|^|$root/|" > "$file"
    grep -h '^rtl/' "$root/rtl/lg_core.f" "$root/rtl/lg_default.f" | sed "s|^|$root/|" >> "$file"
    for unit in "$@"; do
        grep -q "/rtl/$unit.v\$" "$file" || { echo "no RTL file of $unit"; return 1; }
        sed -i "\|/rtl/$unit.v\$|d" "$file"
    done
}

top=lg_top
gates=""
rtl=""
bench_options="--x-data --low-in-reset"
ports="$root/rtl/lg_top.v"
if [ -n "${GATE_RTL:-}" ]; then
    name=lg_top_rtl
elif [ -n "${GATE_UNIT:-}" ]; then
    top=$GATE_UNIT
    name=$GATE_UNIT
    gates=$(netlist_of "$GATE_UNIT")
    ports=$gates
    bench_options=""
elif [ -n "${GATE_MIX:-}" ]; then
    name="lg_top_mix_$(echo $GATE_MIX | tr ' ' '_')"
    for unit in $GATE_MIX; do
        gates="$gates $(netlist_of "$unit")"
    done
else
    name=lg_top
    [ -s "$netlist_dir/whole/lg_top.v" ] || { echo "no linked top netlist at $netlist_dir/whole/lg_top.v"; exit 1; }
    gates=$(netlist_of lg_top)
    for unit in $units; do
        gates="$gates $(netlist_of "$unit")"
    done
fi
[ "$cell_models" = liberty ] || name="${name}_$cell_models"

# GATE_INIT=random starts every flop of the netlists from a random value drawn
# from GATE_INIT_SEED, as the RTL tests do, in place of X
init_options=""
case "${GATE_INIT:-x}" in
    x) ;;
    random)
        [ "$cell_models" = liberty ] || { echo "GATE_INIT=random needs the Liberty cell models"; exit 1; }
        init_options="--init-seed ${GATE_INIT_SEED:-1}"
        name="${name}_random${GATE_INIT_SEED:-1}"
        ;;
    *)
        echo "GATE_INIT must be x or random"
        exit 1
        ;;
esac
dir="$out/$name"
mkdir -p "$dir"
if [ -n "${GATE_RTL:-}${GATE_MIX:-}" ]; then
    rtl_list "$dir/rtl_files.txt" ${GATE_MIX:-}
    rtl="-I $root/rtl -DLG_USE_MACROS -c $dir/rtl_files.txt"
fi
sources="$cells $macros"
if [ -n "$gates" ] && [ "$cell_models" = platform ]; then
    stdcell="$FLOW_HOME/platforms/asap7/verilog/stdcell"
    sources="$macros $(ls "$stdcell"/asap7sc7p5t_*_RVT_TT_*.v) $stdcell/empty.v $gates"
    [ "$(echo "$sources" | wc -w)" -gt 8 ] || { echo "PDK cell models missing in $stdcell"; exit 1; }
elif [ -n "$gates" ]; then
    sources="$sources $dir/cell_udps.v $dir/netlist.v"
fi

# Netlists rewritten with the cell primitives, kept while newer than their
# sources because the whole engine takes minutes
primitives() {
    [ -n "$gates" ] && [ "$cell_models" = liberty ] || return 0
    local source
    local stale=0
    for source in "$root/dv/gate/cell_udps.py" "$root/dv/gate/flop_check.py" "$root"/rtl/*.v "$root"/rtl/common/*.v \
        $gates; do
        [ "$dir/netlist.v" -nt "$source" ] || stale=1
    done
    [ -s "$dir/cell_udps.v" ] && [ -s "$dir/flops.json" ] || stale=1
    [ "$(cat "$dir/netlist.list" 2>/dev/null)" = "$gates" ] || stale=1
    [ $stale = 1 ] || return 0
    rm -f "$dir/primitives.log"
    measured "$dir/primitives.log" python3 "$root/dv/gate/cell_udps.py" $(printf -- '--liberty %s ' $liberty) $init_options \
        --flop-map "$dir/flops.json.tmp" --rtl "$root/rtl" "$dir/cell_udps.v.tmp" "$dir/netlist.v.tmp" $gates >> "$dir/primitives.log" 2>&1 \
        || { cat "$dir/primitives.log"; echo "cell primitives of $name failed"; exit 1; }
    mv "$dir/cell_udps.v.tmp" "$dir/cell_udps.v"
    mv "$dir/netlist.v.tmp" "$dir/netlist.v"
    mv "$dir/flops.json.tmp" "$dir/flops.json"
    echo "$gates" > "$dir/netlist.list"
    cat "$dir/primitives.log"
}

# The whole engine needs several GB in Icarus, so memory is capped
ulimit -v "${GATE_MEMORY_KB:-10000000}"

# Runs a command under nice with its time and peak memory in the log
measured() {
    local log=$1
    shift
    /usr/bin/time -f "elapsed %e s, peak memory %M KB" -a -o "$log" nice -n 5 "$@"
}

# Every flop still X at the end of reset, by RTL register, from the gate_flop
# lines of a reset log. The table and its verdict are added to that log.
flop_report() {
    local log=$1
    [ -n "$gates" ] || return 0
    if [ "$cell_models" != liberty ]; then
        echo "FAIL: the X flop check needs the Liberty cell models" >> "$log"
        return 0
    fi
    python3 "$root/dv/gate/flop_check.py" "$dir/flops.json" "$log" --rtl "$root/rtl" \
        --out "$dir/x_flops_table.txt" --list "$dir/x_flops.txt" > "$dir/x_flops.log" 2>&1 \
        || grep -q "^FAIL" "$dir/x_flops.log" || echo "FAIL: X flop report did not finish" >> "$dir/x_flops.log"
    cat "$dir/x_flops.log" >> "$log"
}

# A unit alone gets a testbench of its own ports
if [ "$top" != lg_top ]; then
    [ "$mode" = reset ] || { echo "a case runs on the whole engine only"; exit 1; }
    primitives
    python3 "$root/dv/gate/reset_bench.py" $bench_options --defines "$root/rtl/lg_defines.vh" \
        "$ports" "$top" "$dir/tb_gate_reset.v"
    rm -f "$dir/reset.log"
    measured "$dir/reset.log" iverilog -g2005 -o "$dir/reset.vvp" -s tb_gate_reset -DGATE_FLOP_SCOPE=tb_gate_reset \
        $sources "$dir/tb_gate_reset.v" >> "$dir/reset.log" 2>&1 \
        || { cat "$dir/reset.log"; echo "compile of $name failed"; exit 1; }
    measured "$dir/reset.log" vvp -n "$dir/reset.vvp" >> "$dir/reset.log" 2>&1 || true
    flop_report "$dir/reset.log"
    grep -v "^gate_flop " "$dir/reset.log"
    grep -q "^PASS" "$dir/reset.log" && ! grep -q "^FAIL" "$dir/reset.log"
    exit
fi

# The engine's reset check and case share one compile, which is kept while
# its sources are unchanged because the whole engine takes long to compile
python3 "$root/dv/gate/reset_bench.py" --include $bench_options --defines "$root/rtl/lg_defines.vh" \
    "$ports" "$top" "$dir/tb_gate_reset_check.vh"
dump=""
[ -z "${GATE_DUMP:-}" ] || dump="-DGATE_DUMP_SCOPE=$GATE_DUMP"
compile="iverilog -g2005 -o $dir/lg_top.vvp -s tb_gate_case -DGATE_FLOP_SCOPE=tb_gate_case $dump -I $root/rtl -I $dir $sources $rtl $root/dv/gate/tb_gate_case.v"
key=$( (echo "$compile"; md5sum "$root"/dv/gate/*.* "$root"/rtl/*.vh "$dir/tb_gate_reset_check.vh" $cells \
    $(cat "$dir/rtl_files.txt" 2>/dev/null); [ -z "$gates" ] || stat -c '%n %s %Y' $gates) | md5sum)
if [ ! -s "$dir/lg_top.vvp" ] || [ "$(cat "$dir/compile.key" 2>/dev/null)" != "$key" ]; then
    rm -f "$dir/lg_top.vvp" "$dir/compile.key"
    primitives
    echo "compile of $name" > "$dir/compile.log"
    measured "$dir/compile.log" $compile >> "$dir/compile.log" 2>&1 \
        || { cat "$dir/compile.log"; echo "compile of $name failed"; exit 1; }
    echo "$key" > "$dir/compile.key"
fi
cat "$dir/compile.log"

case "$mode" in
    reset)
        rm -f "$dir/reset.log"
        (cd "$dir" && measured "$dir/reset.log" vvp -n "$dir/lg_top.vvp" +reset_check >> "$dir/reset.log" 2>&1) || true
        flop_report "$dir/reset.log"
        grep -v "^gate_flop " "$dir/reset.log"
        grep -q "^PASS" "$dir/reset.log" && ! grep -q "^FAIL" "$dir/reset.log"
        ;;
    case)
        case_name=${2:-gate_gather_update}
        seed=${3:-1}
        work="$dir/${case_name}_s$seed"
        mkdir -p "$work"
        rm -f "$work/dump.txt" "$work/sim.log" "$work/check.log"
        LG_BUILD=default python3 "$root/dv/tests/gen_case.py" "$case_name" "$seed" "$work"
        (cd "$work" && measured "$work/sim.log" vvp -n "$dir/lg_top.vvp" +reset_check "+case=$work" \
            "+max_cycles=${GATE_MAX_CYCLES:-200000}" ${GATE_PLUSARGS:-} >> "$work/sim.log" 2>&1) || true
        grep -v "^gate_flop " "$work/sim.log"
        python3 "$root/dv/tests/check.py" "$work" | tee "$work/check.log"
        grep -q "^PASS" "$work/sim.log" && ! grep -q "^FAIL" "$work/sim.log"
        ;;
    *)
        echo "unknown mode $mode"
        exit 1
        ;;
esac
