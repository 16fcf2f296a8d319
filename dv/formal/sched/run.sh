#!/usr/bin/env bash
# Scheduler proofs; "quick" runs the bounded checks and covers, not the unbounded proofs
here="$(cd "$(dirname "$0")" && pwd)"
exec "$here/../run_proofs" "$here/sched.sby" "$here/../../../build/sched_formal" \
  "$([ "${1:-}" = quick ] && echo '^prove_')"
