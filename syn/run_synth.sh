#!/usr/bin/env bash
# Synthesizes the whole engine with Yosys and reports cells and timing
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
FLOW_TARGET=synth bash "$root/syn/run_pnr.sh" lg_top
