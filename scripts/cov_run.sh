#!/usr/bin/env bash
# =============================================================================
# cov_run.sh : run a test binary with its own coverage file
# =============================================================================
# Copied next to the binary as <binary>.run. HZ_COV_DIR names the data folder.
set -u
binary="${0%.run}"
name=$(basename "$binary")
for arg in "$@"; do
  case "$arg" in
    +TEST=*) name+=".${arg#+TEST=}" ;;
    +SEED=*) name+=".s${arg#+SEED=}" ;;
    +*=*)    name+=".$(printf '%s' "${arg#+}" | tr -c 'A-Za-z0-9_=\n' '_')" ;;
  esac
done
: "${HZ_COV_DIR:?HZ_COV_DIR must name the coverage data folder}"
exec "$binary" "$@" "+verilator+coverage+file+$HZ_COV_DIR/$name.dat"
