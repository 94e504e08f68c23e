#!/usr/bin/env bash
# Build the test programs and run the trace library tests
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

unit_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
dv_dir=$(cd "$unit_dir/../.." && pwd)
mkdir -p "$1"
out_dir=$(cd "$1" && pwd)
CXX=${CXX:-g++}
CXXFLAGS=(-std=c++17 -O2 -Wall -Wextra -Wpedantic -Werror -I "$dv_dir/harness/trace")
OBJDUMP=${RISCV_OBJDUMP:-riscv64-unknown-elf-objdump}
library=("$dv_dir"/harness/trace/*.cpp)

# Build the programs and their commit logs
"$dv_dir/scripts/build_cases.sh" "$out_dir/cases"

# Build the tests
echo "run_tests: compiling the trace tests"
"$CXX" "${CXXFLAGS[@]}" "$unit_dir/test_decode.cpp" "${library[@]}" -o "$out_dir/test_decode"
"$CXX" "${CXXFLAGS[@]}" "$unit_dir/test_commit_log.cpp" "${library[@]}" -o "$out_dir/test_commit_log"
riscv64-unknown-elf-gcc -march=rv64gc -mabi=lp64d -c "$unit_dir/decode_forms.S" -o "$out_dir/decode_forms.o"

# Run them, both even when the first fails
status=0
echo "run_tests: decoder against objdump"
"$out_dir/test_decode" "$OBJDUMP" "$out_dir/decode_forms.o" "$out_dir"/cases/*.elf || status=1
echo "run_tests: commit log replay"
"$out_dir/test_commit_log" "$out_dir/cases" || status=1
exit $status
