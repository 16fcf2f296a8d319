#!/usr/bin/env bash
# Runs every address generator proof; exits non-zero unless each one passes
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
out="$root/build/addr_gen/formal"
export TMPDIR=/tmp

command -v sby >/dev/null || { echo "sby not found"; exit 1; }
mkdir -p "$out"

tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$here/addr_gen.sby")
[ -n "$tasks" ] || { echo "no proof tasks in addr_gen.sby"; exit 1; }

# Proofs run side by side; "quick" leaves out the 16 x 4 task, which takes minutes
if [ "${1:-}" = "quick" ]; then
  tasks=$(echo "$tasks" | grep -v '^d16_')
fi

cd "$here"
for task in $tasks; do
  (
    start=$(date +%s)
    sby -f -d "$out/$task" addr_gen.sby "$task" >"$out/$task.log" 2>&1
    code=$?
    seconds=$(($(date +%s) - start))
    if [ "$code" -eq 0 ] && [ -f "$out/$task/PASS" ]; then
      echo "PASS  $task (${seconds} s)"
    else
      echo "FAIL  $task (exit $code, ${seconds} s; $out/$task.log)"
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
