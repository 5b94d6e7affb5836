#!/usr/bin/env bash
# =============================================================================
# run.sh : hz_csr unit tests on the small build
# =============================================================================
# Usage: run.sh BINARY RESULTFILE
here=$(dirname "$0")
exec bash "$here/../run_tests.sh" "$here/tests.list" 60 'hz_csr_small.{test}.seed{seed}' "$@"
