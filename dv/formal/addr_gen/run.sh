#!/usr/bin/env bash
# Address generator proofs: the CI set, "quick" (make test) or "full" (the 16 x 4 task)
here="$(cd "$(dirname "$0")" && pwd)"
exec "$here/../run_proofs" -j 2 -t "${1:-ci}" "$here/../../../build/formal" "$here/addr_gen.sby"
