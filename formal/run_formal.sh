#!/usr/bin/env bash
# Formal proof runner

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/formal}
limit=${PROOF_TIMEOUT:-900}
only=${PROOFS:-}
jobs=${PROOF_JOBS:-4}
mkdir -p "$build"
cd "$root" || exit 1

passed=0
failed=0

# Read one key of a section from a generated task configuration
option() {
  awk -v section="[$2]" -v key="$3" '
    $0 == section { inside = 1; next }
    /^\[/ { inside = 0 }
    inside && NF && key == "" { print; exit }
    inside && $1 == key { print $2; exit }
  ' "$1"
}

# Describe how a task was decided
method() {
  local mode depth engine
  mode=$(option "$1" options mode)
  depth=$(option "$1" options depth)
  engine=$(option "$1" engines "")
  case "$mode $engine" in
    "prove smtbmc"*) echo "k-induction depth ${depth:-20} ($engine)" ;;
    "prove abc pdr"*) echo "pdr, unbounded" ;;
    "bmc "*) echo "bounded, depth ${depth:-20} ($engine)" ;;
    "cover "*) echo "cover, depth ${depth:-20} ($engine)" ;;
    *) echo "$mode ($engine)" ;;
  esac
}

# Run one task and write its result line
run_task() {
  local sby_file=$1 task=$2 name=$3 workdir=$4
  local start=$SECONDS rc status how
  # shellcheck disable=SC2046
  timeout "$limit" sby -f -d "$workdir" "$sby_file" $([ "$task" = default ] || echo "$task") \
    >"$workdir.log" 2>&1
  rc=$?
  status=$(cut -d' ' -f1 "$workdir/status" 2>/dev/null)
  [ $rc -eq 124 ] && status=TIMEOUT
  how=$(method "$workdir/config.sby" 2>/dev/null)
  if [ $rc -eq 0 ] && [ "$status" = PASS ]; then
    printf '  %-28s pass     %-44s %5d s\n' "$name" "$how" $((SECONDS - start)) >"$workdir.result"
  else
    {
      printf '  %-28s %-8s %-44s %5d s\n' "$name" "${status:-ERROR}" "$how" $((SECONDS - start))
      grep -E "failed assertion|unreached cover|ERROR" "$workdir/logfile.txt" 2>/dev/null | head -n 5 | sed 's/^/    /'
    } >"$workdir.result"
  fi
}

# Start every task of every proof file, a few at a time
names=()
for sby_file in formal/*.sby; do
  base=$(basename "$sby_file" .sby)
  tasks=$(awk '/^\[tasks\]/ { inside = 1; next } /^\[/ { inside = 0 } inside && NF { print $1 }' "$sby_file")
  for task in ${tasks:-default}; do
    name="${base#gtw_}:$task"
    if [ -n "$only" ] && ! grep -qw -- "$name" <<<"$only"; then
      continue
    fi
    workdir="$build/${base}_$task"
    rm -f "$workdir.result"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    echo "running $name"
    run_task "$sby_file" "$task" "$name" "$workdir" &
    names+=("$name:$workdir")
  done
done
wait

# Report in task order
for entry in "${names[@]}"; do
  workdir=${entry#*:*:}
  if [ -f "$workdir.result" ]; then
    cat "$workdir.result"
    if grep -q " pass " "$workdir.result"; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  else
    printf '  %-28s no result\n' "${entry%:*}"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $passed -gt 0 ] && [ $failed -eq 0 ]
