#!/usr/bin/env bash
# Builds the reference model with its self-test and runs it
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
out="$root/build/model"
mkdir -p "$out"

# The model alone must build without warnings
for source in "$here"/../*.c; do
  cc -std=c11 -O2 -Wall -Wextra -Werror -I "$here" -c "$source" -o "$out/$(basename "${source%.c}").o"
done

cc -std=c11 -O2 -Wall -Wextra -Werror -I "$here" -o "$out/model_test" "$here/model_test.c" "$here"/../*.c
"$out/model_test"

cc -std=c11 -O2 -Wall -Wextra -Werror -I "$here" -o "$out/tran_test" "$here/tran_test.c" "$here"/../*.c
"$out/tran_test"

cc -std=c11 -O2 -Wall -Wextra -Werror -I "$here" -o "$out/fault_sim" "$here/fault_sim.c" "$here"/../*.c
"$out/fault_sim"

cc -std=c11 -O2 -Wall -Wextra -Werror -I "$here" -o "$out/pair_sim" "$here/pair_sim.c" "$here"/../*.c
"$out/pair_sim"

cc -std=c11 -O2 -Wall -Wextra -Werror -I "$here" -o "$out/rom_sim" "$here/rom_sim.c" "$here"/../*.c
"$out/rom_sim" "$root"

cc -std=c11 -O2 -Wall -Wextra -Werror -I "$here" -o "$out/ecc_test" "$here/ecc_test.c" "$here"/../*.c
"$out/ecc_test"

cc -std=c11 -O2 -Wall -Wextra -Werror -I "$here" -o "$out/ecc_sim" "$here/ecc_sim.c" "$here"/../*.c
"$out/ecc_sim"

# The transparent fault simulation runs its three types side by side
cc -std=c11 -O2 -Wall -Wextra -Werror -I "$here" -o "$out/tran_sim" "$here/tran_sim.c" "$here"/../*.c
pids=()
for type in tf tg th; do
  "$out/tran_sim" "$type" > "$out/tran_sim_$type.log" &
  pids+=($!)
done
status=0
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
cat "$out"/tran_sim_tf.log "$out"/tran_sim_tg.log "$out"/tran_sim_th.log
exit $status
