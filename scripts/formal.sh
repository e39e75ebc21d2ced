#!/usr/bin/env bash
# Formal proofs with SymbiYosys

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-300}
cores=$(nproc)
parallel=${FORMAL_JOBS:-$((cores < 4 ? cores : 4))}

# Keep abc away from long temporary paths
export TMPDIR=/tmp

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: required tool $tool not found" >&2
    exit 1
  fi
done

mkdir -p "$out/result"
out=$(cd "$out" && pwd)
rm -f "$out"/result/* "$out"/*.cpu

# Run one task of one .sby file and record its verdict. The limit is on the CPU seconds of the
# task, so that a loaded machine with few cores does not fail a proof that an idle one passes.
# Each process stops at the limit, and a hang without CPU use stops at four times it.
run_task() {
  local name=$1 task=$2 label dir config mode depth engine started rc verdict word seconds cpu
  label=$name${task:+/$task}
  dir=$out/$name${task:+_$task}
  config=$(cd "$root/formal" && sby --dumpcfg "$name.sby" $task 2>/dev/null)
  mode=$(awk '$1 == "mode" { print $2 }' <<<"$config")
  depth=$(awk '$1 == "depth" { print $2 }' <<<"$config")
  depth=${depth:-20}
  engine=$(awk '/^\[engines\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print; exit }' \
    <<<"$config")
  started=$SECONDS

  (
    cd "$root/formal" || exit 1
    ulimit -S -t "$limit"
    TIMEFORMAT='%U %S'
    { time timeout -k 10 "$((4 * limit))" sby -f -d "$dir" "$name.sby" $task >"$dir.log" 2>&1; } \
      2>"$dir.cpu"
  )
  rc=$?
  seconds=$((SECONDS - started))
  cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$dir.cpu" 2>/dev/null)
  cpu=${cpu:-0}

  word=$(awk 'NR == 1 { print $1 }' "$dir/status" 2>/dev/null)
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    verdict="FAIL (no end after $((4 * limit)) s)"
  elif [ "$cpu" -ge "$limit" ]; then
    verdict="FAIL (timed out after ${limit} CPU s)"
  elif [ "$rc" -ne 0 ] || [ "$word" != "PASS" ]; then
    case "$word" in
      FAIL) verdict="FAIL" ;;
      UNKNOWN) verdict="FAIL (undecided)" ;;
      *) verdict="ERROR (sby exit $rc)" ;;
    esac
  else
    case "$mode" in
      prove) verdict="PASS (unbounded)" ;;
      bmc) verdict="PASS (bounded, depth $depth)" ;;
      cover) verdict="PASS (covered within depth $depth)" ;;
      *) verdict="ERROR (unknown mode $mode)" ;;
    esac
  fi

  echo "formal: $label: $verdict, $engine, ${seconds} s, ${cpu} CPU s" \
    | tee "$out/result/${label//\//_}"
  if [[ "$verdict" != PASS* ]]; then
    grep -E "failed assertion|ERROR|Assert failed|unreached" "$dir.log" | head -n 5 | sed 's/^/    /'
    echo "    log: $dir.log"
  fi
}

# List every task of every proof, pdr proofs first because they take longest
shopt -s nullglob
files=("$root"/formal/*.sby)
if [ "${#files[@]}" -eq 0 ]; then
  echo "formal: no .sby files found" >&2
  exit 1
fi

slow=()
fast=()
for file in "${files[@]}"; do
  name=$(basename "$file" .sby)
  tasks=$(cd "$root/formal" && sby --dumptasks "$name.sby" 2>/dev/null)
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    [ "$task" != "-" ] || task=""
    if (cd "$root/formal" && sby --dumpcfg "$name.sby" $task 2>/dev/null) | grep -q "^abc pdr"; then
      slow+=("$name:$task")
    else
      fast+=("$name:$task")
    fi
  done
done
pairs=("${slow[@]}" "${fast[@]}")

echo "formal: ${#pairs[@]} tasks, $parallel at a time, ${limit} CPU s each, in $out"

# Run the tasks in parallel
for pair in "${pairs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  run_task "${pair%%:*}" "${pair#*:}" &
done
wait

# Summarize
passed=$(grep -l ": PASS" "$out"/result/* 2>/dev/null | wc -l)
total=${#pairs[@]}
cpu=$(cat "$out"/*.cpu 2>/dev/null | awk '{ sum += $1 + $2 } END { printf "%.0f", sum }')
echo "formal: $passed of $total tasks passed in ${SECONDS} s, ${cpu} CPU s"
[ "$passed" -eq "$total" ]
