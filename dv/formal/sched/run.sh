#!/usr/bin/env bash
# Scheduler proofs: the CI set, or "full" (unbounded proofs and the check with the real program check)
here="$(cd "$(dirname "$0")" && pwd)"
exec "$here/../run_proofs" -j 2 -t "${1:-ci}" "$here/../../../build/formal" "$here/sched.sby"
