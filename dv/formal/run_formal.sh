#!/bin/bash
# Run SymbiYosys proofs and report each result
#
# usage: run_formal.sh BUILD_DIR SBY_FILE[:TASK]...
#
# FORMAL_TIMEOUT (seconds, default 1800) bounds each proof; a proof cut off there is undecided.
# FORMAL_JOBS (default half the cores) proof files run at a time.
#
# Units whose own assertions use SVA that the Yosys front end does not read are proved through a
# wrapper: the wrapper and its checker are elaborated against a port-only stub of the unit, and the
# unit itself is then read with its own assertions ignored. The stubs and wrappers are made here
# from the unit's module header.

set -u
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
OUT=$1
shift
export TMPDIR=/tmp TERM=xterm

command -v sby > /dev/null || { echo "formal: FAIL, sby is not on PATH"; exit 1; }
mkdir -p "$OUT/gen" "$OUT/work"
cd "$OUT" || exit 1
ln -sfn "$ROOT/rtl" rtl
ln -sfn "$ROOT/dv/formal" formal

# Make the port-only stub and the wrapper of each unit. A unit whose properties sit in checkers
# bound to its submodules has an input contract module (_env) in the wrapper instead.
for file in "$ROOT"/rtl/common/*.sv "$ROOT"/rtl/core/*.sv; do
  unit=$(basename "$file" .sv)
  checker=${unit}_check
  [[ -f "$ROOT/dv/formal/${unit}_env.sv" ]] && checker=${unit}_env
  [[ -f "$ROOT/dv/formal/${checker}.sv" ]] || continue
  header=$(awk '/^module /{p=1} p{print} p&&/^\);/{exit}' "$file")
  params=$(printf '%s\n' "$header" | sed -n 's/^ *parameter *int *\([A-Z_0-9]*\) *=.*/\1/p')
  list=""
  for param in $params; do
    list="${list:+$list, }.$param($param)"
  done
  printf '%s\nendmodule\n' "$header" > "gen/${unit}_stub.sv"
  printf '%s\n  %s%s u_dut (.*);\n  %s%s u_check (.*);\nendmodule\n' \
    "${header/module $unit/module ${unit}_formal}" "$unit" "${list:+ #($list)}" "$checker" \
    "${list:+ #($list)}" > "gen/${unit}_formal.sv"
done

# Name a proof FILE[:TASK] as FILE_TASK
proof_name() {
  local sby_file=${1%%:*} task=""
  [[ $1 == *:* ]] && task=${1#*:}
  echo "$(basename "$sby_file" .sby)${task:+_$task}"
}

# Run one proof and write its report lines to work/NAME.result, ending with its status
run_proof() {
  local proof=$1 sby_file task name workdir start seconds result engine depth status=0
  sby_file=${proof%%:*}
  task=""
  [[ $proof == *:* ]] && task=${proof#*:}
  name=$(proof_name "$proof")
  workdir=work/$(basename "$sby_file" .sby)
  start=$(date +%s)
  timeout "${FORMAL_TIMEOUT:-1800}" sby -f --prefix "$workdir" "$ROOT/dv/formal/$sby_file" $task \
    > "work/$name.log" 2>&1
  seconds=$(( $(date +%s) - start ))
  result=$(cat "work/$name/status" 2>/dev/null | awk '{print $1}')
  engine=$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' "work/$name/logfile.txt" 2>/dev/null | head -1)
  depth=$(awk '$1 == "depth" {print $2}' "work/$name/config.sby" 2>/dev/null)
  {
    case "$result" in
      PASS)
        if grep -q '^mode cover' "work/$name/config.sby"; then
          echo "formal: $name reached every cover point within depth ${depth:-20} ($engine, ${seconds} s)"
        elif grep -q '^mode bmc' "work/$name/config.sby"; then
          echo "formal: $name bounded at depth ${depth:-20}, no counterexample ($engine, ${seconds} s)"
        elif [[ $engine == smtbmc* ]]; then
          echo "formal: $name proved by induction at depth ${depth:-20} ($engine, ${seconds} s)"
        else
          echo "formal: $name proved ($engine, ${seconds} s)"
        fi
        ;;
      FAIL)
        status=1
        echo "formal: $name FAIL ($engine, ${seconds} s)"
        grep -E 'failed assertion|counterexample trace|unreached cover' "work/$name/logfile.txt" \
          | sed 's/^.*summary: */formal:   /'
        ;;
      *)
        status=1
        if (( seconds >= ${FORMAL_TIMEOUT:-1800} )); then
          echo "formal: $name undecided, cut off after ${seconds} s, see $OUT/work/$name.log"
        else
          echo "formal: $name ${result:-ERROR}, undecided ($engine, ${seconds} s), see $OUT/work/$name.log"
        fi
        ;;
    esac
    echo "status $status"
  } > "work/$name.result"
}

# Run the proofs of FORMAL_JOBS proof files at a time and report them in the order given
# The tasks of one proof file share its status database, which sby cannot create from two
# processes at once, so they run one after another.
status=0
begin=$(date +%s)
jobs_max=${FORMAL_JOBS:-$(( ($(nproc) + 1) / 2 ))}
names=()
files=()
declare -A group
for proof in "$@"; do
  sby_file=${proof%%:*}
  name=$(proof_name "$proof")
  names+=("$name")
  rm -f "work/$name.result"
  [[ -v group[$sby_file] ]] || files+=("$sby_file")
  group[$sby_file]+="$proof "
done
for sby_file in "${files[@]}"; do
  while (( $(jobs -rp | wc -l) >= jobs_max )); do
    wait -n
  done
  (
    for proof in ${group[$sby_file]}; do
      echo "formal: running $(proof_name "$proof")"
      run_proof "$proof"
    done
  ) &
done
wait
for name in "${names[@]}"; do
  if [[ -f work/$name.result ]] && tail -n 1 "work/$name.result" | grep -q '^status [01]$'; then
    sed '$d' "work/$name.result"
    tail -n 1 "work/$name.result" | grep -q '^status 0$' || status=1
  else
    status=1
    echo "formal: $name gave no result, see $OUT/work/$name.log"
  fi
done
echo "formal: $# proofs in $(( $(date +%s) - begin )) s, $([[ $status == 0 ]] && echo PASS || echo FAIL)"
exit $status
