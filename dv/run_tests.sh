#!/usr/bin/env bash
# Simulation test runner

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/test}
mkdir -p "$build"
sim=${SIM:?SIM must name the simulator command}
seed_opt=${SIM_SEED:?}
only=${TESTS:-}
jobs=${TEST_JOBS:-$(nproc)}

known=$(grep -oE '^- ``[a-z0-9_:]+``' "$root/doc/known_issues.rst" 2>/dev/null | tr -d '` -' || true)

passed=0
failed=0
known_failed=0
declare -A job_name=()
declare -A job_start=()

# Judge one finished simulation from its log and exit status. Any ERROR line fails the test as
# well, so that an assertion message counts even if the exit status were to miss it.
judge() {
  local name=$1 status=$2 seconds=$3
  local log="$build/${name//:/_}.log"
  if [ "$status" -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log" \
    && ! grep -q "^ERROR" "$log"; then
    passed=$((passed + 1))
    echo "  $name passed in $seconds s: $(grep -E '^MEASURED' "$log" | tr '\n' ' ')"
  elif grep -qx -- "$name" <<<"$known"; then
    known_failed=$((known_failed + 1))
    echo "  $name failed, listed as a known issue (log $log)"
  else
    failed=$((failed + 1))
    echo "  $name FAILED (log $log)"
    tail -n 15 "$log" | sed 's/^/    /'
  fi
}

# Wait for any running simulation and judge it
reap() {
  local pid status
  wait -n -p pid
  status=$?
  judge "${job_name[$pid]}" "$status" "$((SECONDS - job_start[$pid]))"
  unset "job_name[$pid]" "job_start[$pid]"
}

# Start one simulation in the background once a slot is free
run_one() {
  local name=$1 list=$2 top=$3 seed=$4
  shift 4
  if [ -n "$only" ] && ! grep -qw -- "$name" <<<"$only"; then
    return
  fi
  while [ "${#job_name[@]}" -ge "$jobs" ]; do
    reap
  done
  local log="$build/${name//:/_}.log"
  echo "running $name (seed $seed)"
  # shellcheck disable=SC2086
  (cd "$root" && exec $sim -f "$list" "$@" --top "$top" $seed_opt "$seed" $RANDOM_INIT_OPTS) >"$log" 2>&1 &
  job_name[$!]=$name
  job_start[$!]=$SECONDS
}

# Top-level tests of one block, in the order of its test list
run_block() {
  local prefix=$1 folder=$2 list=$3 top=$4 props=$5
  [ -f "$root/$folder/tests.txt" ] || return
  RANDOM_INIT_OPTS="${RANDOM_INIT_FMT:+$(printf -- "$RANDOM_INIT_FMT" 1 "$top")}"
  local test seed
  while read -r test seed; do
    case "$test" in ''|'#'*) continue ;; esac
    # shellcheck disable=SC2086
    run_one "$prefix:$test" "$list" "tb_${top#gtw_}" "${seed:-1}" $props -f "$folder/tb.f" \
      "+TEST=$test" "+OUTDIR=$build"
  done <"$root/$folder/tests.txt"
}

# Top-level tests
run_block top dv/top rtl/gtw.f gtw_top "-f formal/gtw_props.f"
run_block hh dv/hh_top rtl/gtw_hh.f gtw_hh_top "-f formal/gtw_hh_props.f"
run_block du dv/du_top rtl/gtw_du.f gtw_du_top "-f formal/gtw_du_walk_props.f -f formal/gtw_du_props.f"

# Unit tests
for dir in "$root"/dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/tb_$unit.sv" ] || continue
  list=rtl/gtw.f
  case "$unit" in
    hh_*) list=rtl/gtw_hh.f ;;
    du_*) list=rtl/gtw_du.f ;;
  esac
  RANDOM_INIT_OPTS="${RANDOM_INIT_FMT:+$(printf -- "$RANDOM_INIT_FMT" 1 "gtw_$unit")}"
  run_one "unit:$unit" "$list" "tb_$unit" 1 "dv/unit/$unit/tb_$unit.sv"
done

# Collect the rest
while [ "${#job_name[@]}" -gt 0 ]; do
  reap
done

echo "known issues failing as listed: $known_failed"
echo "$passed passed, $failed failed"

# Fail a run in which no test matched the selection
if [ $((passed + failed + known_failed)) -eq 0 ]; then
  echo "no test matches '$only'"
  exit 1
fi
[ $failed -eq 0 ]
