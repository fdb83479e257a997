#!/usr/bin/env bash
# Input and output port bits of lg_top and its units in the default build
# Usage: port_bits.sh [table file] [module ...]
#
# The bits are counted on the elaborated design rather than the netlists, so
# the table takes one elaboration of about half a minute. Each unit is found
# by its instance in lg_top, with the parameters that lg_top gives it.
# LG_ROOT selects the tree whose RTL is read.
set -euo pipefail
root="${LG_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}"
table="${1:-}"
[ $# -eq 0 ] || shift
modules="${*:-lg_regs lg_reconf lg_queue lg_index lg_track lg_fetch lg_cache lg_assemble lg_convert lg_reduce lg_output lg_update lg_top}"

[ -z "$table" ] || rm -f "$table"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Hierarchy kept, so every instance is a module of its own, named after its
# module and instance path (lg_queue$lg_top.u_queue)
if ! (cd "$root" && TMPDIR=/tmp "${YOSYS:-yosys}" -q -l "$work/yosys.log" -p \
    "read_slang --keep-hierarchy --top lg_top -f rtl/lg_default.f; hierarchy -top lg_top; tee -q -o $work/ports.txt portlist *" \
    >/dev/null 2>&1); then
    tail -n 20 "$work/yosys.log" >&2
    echo "elaboration of lg_top failed in $root" >&2
    exit 1
fi

# Sum the widths by direction. A module found twice or not at all fails, and
# so does a port that is neither input nor output.
awk -v modules="$modules" '
    BEGIN {
        count = split(modules, names, " ")
        for (i = 1; i <= count; i++) {
            wanted[names[i]] = 1
        }
        status = 0
    }
    $1 == "module" {
        unit = $2
        sub(/\$.*/, "", unit)
        current = (unit in wanted) ? unit : ""
        if (current != "") {
            found[current]++
        }
        next
    }
    current == "" || NF == 0 { next }
    {
        range = $2
        gsub(/[\[\]]/, "", range)
        split(range, bounds, ":")
        width = bounds[1] - bounds[2]
        width = (width < 0 ? -width : width) + 1
        if ($1 == "input") {
            inputs[current] += width
        } else if ($1 == "output") {
            outputs[current] += width
        } else {
            print "port " $NF " of " current " is " $1 > "/dev/stderr"
            status = 1
        }
    }
    END {
        printf "%-12s %9s %9s\n", "unit", "in_bits", "out_bits"
        for (i = 1; i <= count; i++) {
            unit = names[i]
            if (found[unit] != 1) {
                print unit " is instantiated " found[unit] + 0 " times in lg_top" > "/dev/stderr"
                status = 1
                continue
            }
            printf "%-12s %9d %9d\n", unit, inputs[unit], outputs[unit]
        }
        exit status
    }' "$work/ports.txt" > "$work/table.txt" || status=$?

cat "$work/table.txt"
[ "${status:-0}" -eq 0 ] || exit 1
[ -z "$table" ] || { mkdir -p "$(dirname "$table")" && cp "$work/table.txt" "$table"; }
