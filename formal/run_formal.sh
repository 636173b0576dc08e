#!/usr/bin/env bash
# Formal proof runner

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/formal}
limit=${PROOF_TIMEOUT:-900}
only=${PROOFS:-}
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

# Run every task of every proof file
for sby_file in formal/*.sby; do
  base=$(basename "$sby_file" .sby)
  tasks=$(awk '/^\[tasks\]/ { inside = 1; next } /^\[/ { inside = 0 } inside && NF { print $1 }' "$sby_file")
  for task in ${tasks:-default}; do
    name="${base#gtw_}:$task"
    if [ -n "$only" ] && ! grep -qw -- "$name" <<<"$only"; then
      continue
    fi
    echo "running $name"
    workdir="$build/${base}_$task"
    start=$SECONDS
    # shellcheck disable=SC2046
    timeout "$limit" sby -f -d "$workdir" "$sby_file" $([ "$task" = default ] || echo "$task") \
      >"$workdir.log" 2>&1
    rc=$?
    status=$(cut -d' ' -f1 "$workdir/status" 2>/dev/null)
    [ $rc -eq 124 ] && status=TIMEOUT
    how=$(method "$workdir/config.sby" 2>/dev/null)
    if [ $rc -eq 0 ] && [ "$status" = PASS ]; then
      passed=$((passed + 1))
      printf '  %-28s pass     %-44s %5d s\n' "$name" "$how" $((SECONDS - start))
    else
      failed=$((failed + 1))
      printf '  %-28s %-8s %-44s %5d s\n' "$name" "${status:-ERROR}" "$how" $((SECONDS - start))
      grep -E "failed assertion|unreached cover|ERROR" "$workdir/logfile.txt" 2>/dev/null | head -n 5 | sed 's/^/    /'
    fi
  done
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
