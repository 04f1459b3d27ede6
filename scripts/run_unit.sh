#!/usr/bin/env bash
# =============================================================================
# run_unit.sh : run the hb_fc and hb_ra unit tests on both builds
# =============================================================================
# Arguments are test:seed:patterns runs, test being compare, shared or
# rate/<spread>/<order>, order march or pass.

set -u
cd "$(dirname "$0")/.."

jobs=${UNIT_RUN_JOBS:-$(nproc)}
start=$(date +%s)

commands=()
data_files=()
labels=()
logs=()
for build in large small; do
  mkdir -p build/unit_${build}/logs build/unit_${build}/coverage
  for run in "$@"; do
    IFS=: read -r test seed patterns <<< "$run"
    IFS=/ read -r name spread order <<< "$test"
    args="+TEST=${name} +SEED=${seed} +PATTERNS=${patterns}"
    [ -n "$spread" ] && args="$args +DIST=${spread}"
    [ -n "$order" ] && args="$args +ORDER=${order}"
    log=build/unit_${build}/logs/${test//\//_}_${seed}.log
    data=build/unit_${build}/coverage/${test//\//_}_${seed}_${patterns}.dat
    labels+=("${build}/${test} seed=${seed}")
    logs+=("$log")
    data_files+=("$data")
    commands+=("begin=\$(date +%s%N); build/unit_${build}/Vtb_fc_ra ${args} +verilator+seed+${seed} +verilator+rand+reset+2 +verilator+coverage+file+${data} > ${log} 2>&1; echo \$? > ${log}.rc; echo \$(( (\$(date +%s%N) - begin) / 1000000 )) > ${log}.time")
  done
done

for log in "${logs[@]}"; do rm -f "$log" "$log.rc" "$log.time"; done
rm -f "${data_files[@]}"
printf '%s\0' "${commands[@]}" | xargs -0 -P "$jobs" -I{} bash -c '{}'

# ----------------------------------------------------------------- verdicts
passed=0
failed=0
for k in "${!labels[@]}"; do
  log=${logs[$k]}
  rc=$(cat "$log.rc" 2>/dev/null || echo 127)
  ms=$(cat "$log.time" 2>/dev/null || echo 0)
  seconds="$((ms / 1000)).$((ms % 1000 / 100))"
  if [ "$rc" = 0 ] && grep -q '^PASS ' "$log" && ! grep -q '^FAIL' "$log"; then
    echo "PASS ${labels[$k]} (${seconds} s)"
    passed=$((passed + 1))
  else
    echo "FAIL ${labels[$k]} (${seconds} s, log $log)"
    failed=$((failed + 1))
  fi
done

# ---------------------------------------------------------------- rate table
rates=$(grep -h '^RATE ' "${logs[@]}" 2>/dev/null)
if [ -n "$rates" ]; then
  printf '%-32s %9s %9s %7s\n' "Build, distribution, read order" Patterns Repaired Rate
  sed -E 's#^RATE ([a-z]+)/rate/([a-z]+)/([a-z]+) seed=([0-9]+): patterns ([0-9]+) repaired ([0-9]+) rate ([0-9.]+).*#\1 \2 \3 \5 \6 \7#' \
    <<< "$rates" | while read -r build spread order total repaired rate; do
    printf '%-32s %9s %9s %7s\n' "$build $spread $order" "$total" "$repaired" "$rate"
  done
fi
echo "unit tests took $(( $(date +%s) - start )) s"
echo "${passed} passed, ${failed} failed"
[ "$failed" = 0 ]
