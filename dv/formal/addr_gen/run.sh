#!/usr/bin/env bash
# Address generator proofs; "quick" leaves out the 16 x 4 task, which takes minutes
here="$(cd "$(dirname "$0")" && pwd)"
exec "$here/../run_proofs" "$here/addr_gen.sby" "$here/../../../build/addr_gen/formal" \
  "$([ "${1:-}" = quick ] && echo '^d16_')"
