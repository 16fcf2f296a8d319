#!/usr/bin/env bash
# Runs every scheduler proof; exits non-zero unless each one passes
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
out="$root/build/sched_formal"
export TMPDIR=/tmp

command -v sby >/dev/null || { echo "sby not found"; exit 1; }
mkdir -p "$out"

tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$here/sched.sby")
[ -n "$tasks" ] || { echo "no proof tasks in sched.sby"; exit 1; }

# "quick" runs the bounded checks and the covers only; the unbounded proofs take up to 30 minutes
if [ "${1:-}" = "quick" ]; then
  tasks=$(echo "$tasks" | grep -v '^prove_')
fi

cd "$here"
for task in $tasks; do
  (
    start=$(date +%s)
    sby -f -d "$out/$task" sched.sby "$task" >"$out/$task.log" 2>&1
    code=$?
    seconds=$(($(date +%s) - start))
    if [ "$code" -eq 0 ] && [ -f "$out/$task/PASS" ]; then
      echo "PASS  $task (${seconds} s)"
    else
      failed=$(grep -o 'failed assertion [^ ]*' "$out/$task.log" | head -n 1)
      echo "FAIL  $task (exit $code, ${seconds} s${failed:+, $failed}; $out/$task.log)"
    fi
  ) > "$out/$task.result" &
done
wait

failed=0
for task in $tasks; do
  cat "$out/$task.result"
  grep -q '^PASS' "$out/$task.result" || failed=$((failed + 1))
done

[ "$failed" -eq 0 ] || { echo "$failed proof(s) failed"; exit 1; }
echo "all proofs passed"
