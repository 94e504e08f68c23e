#!/usr/bin/env bash
# Mutant harness build on the seed objects
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 JOBS SEED_OBJ_DIR|- VERILATOR ARGS..." >&2
  exit 2
fi
jobs=$1
seed=$2
verilator=$3
shift 3

# Verilate without the build step, noting the output folder and prefix
args=()
mdir=
top=
while [ $# -gt 0 ]; do
  case $1 in
    --build) ;;
    --Mdir) mdir=$2; args+=("$1" "$2"); shift ;;
    --top-module) top=$2; args+=("$1" "$2"); shift ;;
    *) args+=("$1") ;;
  esac
  shift
done
if [ -z "$mdir" ] || [ -z "$top" ]; then
  echo "verilate_reuse: --Mdir and --top-module are needed" >&2
  exit 2
fi
"$verilator" "${args[@]}"

# Verilator writes every file again. A file equal to the seed's copy gets the seed's time, so that
# make keeps the seed's object of it and compiles only the files that the fault changed.
kept=0
changed=0
for file in "$mdir"/*.cpp "$mdir"/*.h "$mdir"/*.mk; do
  reference=$seed/${file##*/}
  if [ "$seed" != - ] && [ -f "$reference" ] && cmp -s "$file" "$reference"; then
    touch -r "$reference" "$file"
    kept=$((kept + 1))
  else
    changed=$((changed + 1))
  fi
done
echo "verilate_reuse: $changed generated files differ from the seed, $kept kept"

# A precompiled header serves only the flags it was built with, and the seed's objects depend on
# it. When the flags differ from the seed's, the compiler gets the header text to fall back on.
if [ "$seed" != - ] && ! cmp -s "$mdir/V$top.mk" "$seed/V$top.mk"; then
  for header in "$mdir"/*__pch.h; do
    cp "$header" "$header.fast"
    cp "$header" "$header.slow"
  done
fi

# Compile and link as --build does
make -C "$mdir" -f "V$top.mk" -j "$jobs"
