#!/bin/bash
# =============================================================================
# run_models.sh : build and run the Murphi protocol models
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

# ---------------------------------------------------------------- scrub engine
clean="SOFTS 0 RESETS 0"

run scr_row           pass scr_coherence KIND 0 $clean
run scr_column        pass scr_coherence KIND 1 $clean
run scr_scrub         pass scr_coherence HARDS 0 RESETS 0
run scr_soft_row      pass scr_coherence KIND 0 RESETS 0 SOFT_SITE 2 LIVE 0
run scr_soft_column   pass scr_coherence KIND 1 RESETS 0 SOFT_SITE 4 LIVE 0
run scr_reset_row     pass scr_coherence KIND 0 SOFTS 0
run scr_reset_column  pass scr_coherence KIND 1 SOFTS 0
run scr_flaw          pass scr_coherence KIND 0 SPARE_FLAW 1 $clean
run scr_stall_row     pass scr_coherence KIND 0 STALL 8 LIVE 0 $clean
run scr_stall_column  pass scr_coherence KIND 1 STALL 15 LIVE 0 $clean

run scr_ready_row     pass scr_coherence KIND 0 LOW_MAX 7 LIVE 0 $clean
run scr_ready_column  pass scr_coherence KIND 1 LOW_MAX 19 LIVE 0 $clean

# The longest column repair stall is 15 cycles and the longest ready-low run
# 19 cycles, so bounds of 14 and 18 must be hit.
run scr_stall_tight   "repair makes no progress" scr_coherence KIND 1 STALL 14 LIVE 0 $clean
run scr_ready_tight   "ready low too long" scr_coherence KIND 1 LOW_MAX 18 LIVE 0 $clean

# FULL_DRAIN 1 adds the full-queue hold that the engine is built with.
run scr_built_row          pass scr_coherence KIND 0 FULL_DRAIN 1 $clean
run scr_built_column       pass scr_coherence KIND 1 FULL_DRAIN 1 $clean
run scr_built_stall_row    pass scr_coherence KIND 0 FULL_DRAIN 1 STALL 16 LIVE 0 $clean
run scr_built_stall_column pass scr_coherence KIND 1 FULL_DRAIN 1 STALL 28 LIVE 0 $clean
run scr_built_ready_row    pass scr_coherence KIND 0 FULL_DRAIN 1 LOW_MAX 8 LIVE 0 $clean
run scr_built_ready_column pass scr_coherence KIND 1 FULL_DRAIN 1 LOW_MAX 19 LIVE 0 $clean

# Each run below puts back one rule as it stood before the model changed it.
run scr_fix_late      "write-back undoes a functional write" scr_coherence FIX_BYPASS 0 $clean
run scr_queue_late    "mirror queue overflow" scr_coherence QUEUE_EARLY 0 $clean
run scr_window_early  "spare row misses the last data" scr_coherence WINDOW_WAIT 0 $clean
run scr_shadow        "crossing cell misses the last data" scr_coherence SHADOW_CANCEL 0 $clean
run scr_no_yield      "repair makes no progress" scr_coherence MIRROR_YIELD 0 STALL 8 LIVE 0 $clean
run scr_rmw_wback     "read-modify-write undoes a write to spare column 0" scr_coherence \
  KIND 1 RESETS 0 SOFT_SITE 4 RMW_WBACK 0

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
