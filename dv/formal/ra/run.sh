#!/usr/bin/env bash
# Redundancy analysis proofs; "quick" runs the ta check only, which takes about half a minute
here="$(cd "$(dirname "$0")" && pwd)"
exec "$here/../run_proofs" "$here/ra.sby" "$here/../../../build/ra_formal" \
  "$([ "${1:-}" = quick ] && echo '^bmc_tb\|^bmc_tc')"
