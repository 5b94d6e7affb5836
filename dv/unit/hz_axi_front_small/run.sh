#!/usr/bin/env bash
# =============================================================================
# run.sh : hz_axi_front unit tests on the small build
# =============================================================================
# Usage: run.sh BINARY RESULTFILE
here=$(dirname "$0")
exec bash "$here/../run_tests.sh" "$here/tests.list" 120 '{test}_small_s{seed}' "$@"
