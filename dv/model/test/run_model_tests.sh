#!/usr/bin/env bash
# usage: dv/model/test/run_model_tests.sh BUILD_DIR [PYTHON]   from the repo root
set -euo pipefail
out=${1:?build directory}
python=${2:-python3}
mkdir -p "$out"
cflags=(-std=c11 -O2 -Wall -Wextra -Werror -Idv/model)
models=(dv/model/*.c)

gcc "${cflags[@]}" dv/model/test/test_model.c "${models[@]}" -lm -o "$out/test_model"
gcc "${cflags[@]}" dv/model/test/accuracy_model.c "${models[@]}" -lm -o "$out/accuracy_model"
gcc "${cflags[@]}" dv/model/test/test_model_fe.c "${models[@]}" -lm -o "$out/test_model_fe"
gcc "${cflags[@]}" dv/model/test/test_stats.c "${models[@]}" -lm -o "$out/test_stats"
gcc "${cflags[@]}" dv/model/test/test_model_adc.c "${models[@]}" -lm -o "$out/test_model_adc"
gcc "${cflags[@]}" dv/model/test/merge_flood.c "${models[@]}" -lm -o "$out/merge_flood"

pass=0 fail=0
run() {
  if "$@"; then pass=$((pass + 1)); else fail=$((fail + 1)); echo "FAIL: $*"; fi
}
run "$out/test_model"
run "$out/test_stats"
run "$out/test_model_adc"
run "$out/accuracy_model" 100000 "$out/shots.dump"
run "$python" dv/tests/check_llr_scipy.py "$out/shots.dump"
run "$out/test_model_fe" "$out/nco_series.txt"
run "$python" dv/tests/check_nco_spurs.py "$out/nco_series.txt"
# OVERRUN flow control against an independent reading, in two floods
merge_flood() {
  "$out/merge_flood" "$@" >"$out/merge_flood.txt" && "$python" dv/model/test/check_merge_flood.py "$out/merge_flood.txt"
}
run merge_flood 31 3 4 0 1
run merge_flood 19 4 3 2 1
echo "model: $pass passed, $fail failed"
[[ $fail -eq 0 ]]
