#!/bin/bash
# =============================================================================
# run_models.sh : build and run the access network Murphi models
# =============================================================================

set -u
build=${1:-build/protocol}
src=$(cd "$(dirname "$0")" && pwd)
rumur=${RUMUR:-rumur}
cc=${CC:-cc}
limit=300
passed=0
failed=0

# ---------------------------------------------------------------- tools
for tool in "$rumur" "$cc" timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "$build"

# ---------------------------------------------------------------- helpers
# variant NAME MODEL CONSTANT VALUE ... : copy of MODEL with constants replaced
variant() {
  local name=$1 model=$2
  shift 2
  cp "$src/$model.m" "$build/$name.m"
  while [ $# -gt 1 ]; do
    if ! grep -q "^  $1 *: " "$build/$name.m"; then
      echo "model: $name has no constant $1"
      return 1
    fi
    sed -i "s/^\(  $1 *: \).*;/\1$2;/" "$build/$name.m"
    shift 2
  done
}

# check NAME EXPECT : EXPECT is pass, or the assertion text a run must stop on
check() {
  local name=$1 expect=$2 log=$build/$1.log result status
  if ! "$rumur" --quiet --threads 2 --pack-state off --deadlock-detection stuck \
       --output "$build/$name.c" "$build/$name.m" > "$log" 2>&1 \
     || ! "$cc" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >> "$log" 2>&1; then
    echo "model: $name FAILED (build, see $log)"
    failed=$((failed + 1))
    return
  fi

  timeout $limit "$build/$name" > "$log" 2>&1
  status=$?
  result=$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' "$log" | tail -1)
  if [ $status -eq 124 ]; then
    echo "model: $name FAILED (time-out after ${limit}s)"
    failed=$((failed + 1))
  elif [ "$expect" = pass ] && [ $status -eq 0 ] && grep -q 'No error found' "$log"; then
    echo "model: $name passed ($result)"
    passed=$((passed + 1))
  elif [ "$expect" != pass ] && [ $status -ne 0 ] && grep -q "Assertion failed.*$expect" "$log"; then
    echo "model: $name passed (stops on: $expect)"
    passed=$((passed + 1))
  else
    echo "model: $name FAILED (see $log)"
    grep -m2 -E 'failed|error' "$log" | sed 's/^/  /'
    failed=$((failed + 1))
  fi
}

# run NAME EXPECT MODEL [CONSTANT VALUE]...
run() {
  local name=$1 expect=$2
  shift 2
  if variant "$name" "$@"; then
    check "$name" "$expect"
  else
    failed=$((failed + 1))
  fi
}

# ---------------------------------------------------------------- runs
run tan_messages pass tan_messages

for t in 2 3 4 12; do
  run tan_hub_up_t$t pass tan_hub_up T $t
done

# The worst wait at T = 3 is 27 cycles, so a bound of 26 must be hit.
run tan_hub_up_tight "fuse wait bound exceeded" tan_hub_up T 3 BOUND 26

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
