#!/bin/sh
# Top-level tests: run.sh [quick|reduced|full] [default|nocache|noupdate|minimal]
cd "$(dirname "$0")/../.." || exit 1
exec python3 dv/tests/run_tests.py "${1:-quick}" --build "${2:-default}"
