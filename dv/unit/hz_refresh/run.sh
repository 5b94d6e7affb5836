#!/usr/bin/env bash
# =============================================================================
# run.sh : hz_refresh unit tests on fixed seeds
# =============================================================================
# Usage: run.sh BINARY RESULTFILE
here=$(dirname "$0")
JOBS=${JOBS:-2} exec bash "$here/../run_tests.sh" "$here/tests.list" 120 '{test}_s{seed}' "$@"
