#!/usr/bin/env bash
# Build the test programs and their Spike commit logs
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
cases_dir=$(cd "$script_dir/../tests/cases" && pwd)
mkdir -p "$1"
out_dir=$(cd "$1" && pwd)

PROGRAMS=(
  loop_kernel
  nested_loops
  jump_table
  recursion
  call_return
  vcall_array_sorted
  vcall_array_random
  vcall_array_interleaved
  vcall_list_sorted
  vcall_list_random
  vcall_list_interleaved
  straddle
  hostile_alias
  rvc_jalr_edge
  call_leaf_loop
  deep_calls
  vcall_list_long
  vcall_array_shuffled
  vcall_list_shuffled
  device_fifo
  pce_part_alias
  list_pairs
)
MEMORY_BASE=0x80000000
MEMORY_BYTES=0x400000
MAX_LOG_LINES=1000000

# Find the tools
CC=${RISCV_CC:-riscv64-unknown-elf-gcc}
if [ -n "${SPIKE:-}" ]; then
  spike=$SPIKE
elif [ -x "${CHJ_TOOLS:-/tmp/chj-tools}/bin/spike" ]; then
  spike=${CHJ_TOOLS:-/tmp/chj-tools}/bin/spike
else
  spike=$(command -v spike || true)
fi
command -v "$CC" >/dev/null || { echo "error: $CC not found (run dv/scripts/setup_tools.sh)" >&2; exit 1; }
[ -n "$spike" ] && [ -x "$spike" ] || { echo "error: spike not found (run dv/scripts/setup_tools.sh)" >&2; exit 1; }

CFLAGS=(-march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -Wall -Wextra -Werror
  -ffreestanding --specs=picolibc.specs -nostartfiles -T "$cases_dir/link.ld" -I "$cases_dir")

for name in "${PROGRAMS[@]}"; do
  # Pick the sources of this program
  sources=("$cases_dir/crt0.S")
  if [ -f "$cases_dir/$name.c" ]; then
    sources+=("$cases_dir/$name.c")
  else
    sources+=("$cases_dir/$name.S")
  fi
  case $name in
    vcall_*) sources+=("$cases_dir/vcall.c") ;;
  esac

  # Compile and link
  echo "build_cases: compiling $name"
  "$CC" "${CFLAGS[@]}" "${sources[@]}" -o "$out_dir/$name.elf"

  # Run on Spike with the commit log
  echo "build_cases: running $name on spike"
  rc=0
  timeout 120 "$spike" --isa=rv64gc "-m$MEMORY_BASE:$MEMORY_BYTES" --log-commits \
    "--log=$out_dir/$name.log" "$out_dir/$name.elf" || rc=$?
  if [ $rc -ne 0 ]; then
    echo "build_cases: $name failed on spike with exit code $rc" >&2
    exit 1
  fi
  lines=$(wc -l <"$out_dir/$name.log")
  if [ "$lines" -gt $MAX_LOG_LINES ]; then
    echo "build_cases: $name log has $lines lines, over $MAX_LOG_LINES" >&2
    exit 1
  fi
  echo "build_cases: $name done, $lines log lines"
done

echo "build_cases: ${#PROGRAMS[@]} programs in $out_dir"
