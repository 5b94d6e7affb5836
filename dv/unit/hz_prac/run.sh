#!/usr/bin/env bash
# =============================================================================
# run.sh : hz_prac unit tests on fixed seeds
# =============================================================================
# Usage: run.sh BINARY RESULTFILE
here=$(dirname "$0")
exec bash "$here/../run_tests.sh" "$here/tests.list" 120 '{test}_s{seed}' "$@"
