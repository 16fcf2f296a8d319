#!/usr/bin/env bash
# Redundancy analysis checks: the CI set (ta, tb and tc) or "quick" (ta only, for make test)
here="$(cd "$(dirname "$0")" && pwd)"
exec "$here/../run_proofs" -j 2 -t "${1:-ci}" "$here/../../../build/formal" "$here/ra.sby"
