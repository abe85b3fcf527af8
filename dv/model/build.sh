#!/bin/sh
# Build the reference model library and its self-test
set -e

root=$(cd "$(dirname "$0")/../.." && pwd)
src="$root/dv/model"
out="${BUILD:-$root/build}/model"
cflags="-std=c99 -O2 -Wall -Wextra -Werror -fPIC"
sources="trn_model.c trn_model_fe.c trn_model_acq.c trn_model_pac.c trn_model_fpt.c trn_model_seq.c trn_model_sts.c trn_model_pld.c trn_model_unit.c trn_model_dpi.c"

mkdir -p "$out"

# Compile the shared library
echo "model: building $out/libtrn_model.so"
objects=""
for file in $sources; do
  gcc $cflags -c "$src/$file" -o "$out/${file%.c}.o"
  objects="$objects $out/${file%.c}.o"
done
gcc -shared -o "$out/libtrn_model.so" $objects -lm

# Link the self-test against the same objects
echo "model: building $out/trn_model_selftest"
gcc $cflags -c "$src/trn_model_selftest.c" -o "$out/trn_model_selftest.o"
gcc -o "$out/trn_model_selftest" "$out/trn_model_selftest.o" $objects -lm
echo "model: build done"
