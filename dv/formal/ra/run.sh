#!/usr/bin/env bash
# Redundancy analysis proofs; "quick" runs the ta and tc bounded checks only
here="$(cd "$(dirname "$0")" && pwd)"
exec "$here/../run_proofs" "$here/ra.sby" "$here/../../../build/ra_formal" \
  "$([ "${1:-}" = quick ] && echo '^prove_\|^bmc_tb')"
