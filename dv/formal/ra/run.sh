#!/usr/bin/env bash
# Redundancy analysis checks: the CI set of both files, "full" (the long pass checks) or "quick" (tb and tc, for make test)
here="$(cd "$(dirname "$0")" && pwd)"
tag="${1:-ci}"
files=("$here/ra.sby" "$here/pass.sby")
case "$tag" in
  full) files=("$here/pass.sby") ;;
  quick) files=("$here/ra.sby") ;;
esac
exec "$here/../run_proofs" -j 2 -t "$tag" "$here/../../../build/formal" "${files[@]}"
