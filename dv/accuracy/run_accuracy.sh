#!/usr/bin/env bash
# Detector accuracy sweep of the fixed-point and floating-point chains
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/accuracy"
model="$root/dv/model"
mkdir -p "$build"

# Build the harness with the C models; svdpi.h is only needed for the declarations in wr_model.c
echo "accuracy: building the harness"
svdpi=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
gcc -O2 -DCRZ_ACCURACY_MAIN -I"$svdpi" -ffunction-sections -Wl,--gc-sections \
  "$root/dv/accuracy/crz_accuracy.c" \
  "$model"/chan_float.c "$model"/chan_medium.c "$model"/read_live.c "$model"/read_lms.c "$model"/read_loops.c \
  "$model"/read_sova.c "$model"/read_format.c "$model"/read_layout.c "$model"/read_chain.c \
  "$model"/read_ldpc.c "$model"/read_output.c "$model"/wr_model.c \
  -lm -o "$build/crz_accuracy"

# Sweep both chains; extra arguments go to the harness
echo "accuracy: sweeping, log in build/accuracy/accuracy.log"
"$build/crz_accuracy" "$@" | tee "$build/accuracy.log"
