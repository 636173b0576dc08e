#!/usr/bin/env bash
# Simulation test runner

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/test}
mkdir -p "$build"
sim=${SIM:?SIM must name the simulator command}
seed_opt=${SIM_SEED:?}
only=${TESTS:-}

known=$(grep -oE '^- ``[a-z0-9_:]+``' "$root/doc/known_issues.rst" 2>/dev/null | tr -d '` -' || true)

passed=0
failed=0
known_failed=0

# Run one simulation and record its outcome
run_one() {
  local name=$1 list=$2 top=$3 seed=$4
  shift 4
  if [ -n "$only" ] && ! grep -qw -- "$name" <<<"$only"; then
    return
  fi
  local log="$build/${name//:/_}.log"
  echo "running $name (seed $seed)"
  local start=$SECONDS
  # shellcheck disable=SC2086
  (cd "$root" && $sim -f "$list" "$@" --top "$top" $seed_opt "$seed" $RANDOM_INIT_OPTS) >"$log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    passed=$((passed + 1))
    echo "  passed in $((SECONDS - start)) s: $(grep -E '^MEASURED' "$log" | tr '\n' ' ')"
  elif grep -qx -- "$name" <<<"$known"; then
    known_failed=$((known_failed + 1))
    echo "  failed, listed as a known issue (log $log)"
  else
    failed=$((failed + 1))
    echo "  FAILED (log $log)"
    tail -n 15 "$log" | sed 's/^/    /'
  fi
}

# Unit tests
for dir in "$root"/dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/tb_$unit.sv" ] || continue
  list=rtl/gtw.f
  case "$unit" in hh_*) list=rtl/gtw_hh.f ;; esac
  RANDOM_INIT_OPTS="${RANDOM_INIT_FMT:+$(printf -- "$RANDOM_INIT_FMT" 1 "gtw_$unit")}"
  run_one "unit:$unit" "$list" "tb_$unit" 1 "dv/unit/$unit/tb_$unit.sv"
done

# Top-level tests
if [ -f "$root/dv/top/tests.txt" ]; then
  RANDOM_INIT_OPTS="${RANDOM_INIT_FMT:+$(printf -- "$RANDOM_INIT_FMT" 1 gtw_top)}"
  while read -r test seed; do
    case "$test" in ''|'#'*) continue ;; esac
    run_one "top:$test" rtl/gtw.f tb_top "${seed:-1}" -f formal/gtw_props.f -f dv/top/tb.f "+TEST=$test" "+OUTDIR=$build"
  done <"$root/dv/top/tests.txt"
fi

# Heavy-hitter engine top-level tests
if [ -f "$root/dv/hh_top/tests.txt" ]; then
  RANDOM_INIT_OPTS="${RANDOM_INIT_FMT:+$(printf -- "$RANDOM_INIT_FMT" 1 gtw_hh_top)}"
  while read -r test seed; do
    case "$test" in ''|'#'*) continue ;; esac
    run_one "hh:$test" rtl/gtw_hh.f tb_hh_top "${seed:-1}" -f formal/gtw_hh_props.f -f dv/hh_top/tb.f "+TEST=$test" "+OUTDIR=$build"
  done <"$root/dv/hh_top/tests.txt"
fi

echo "known issues failing as listed: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
