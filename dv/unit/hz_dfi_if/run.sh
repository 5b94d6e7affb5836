#!/usr/bin/env bash
# =============================================================================
# run.sh : hz_dfi_if unit tests on fixed seeds
# =============================================================================
# Usage: run.sh BINARY RESULTFILE
here=$(dirname "$0")
exec bash "$here/../run_tests.sh" "$here/tests.list" 60 'hz_dfi_if.{test}.seed{seed}' "$@"
