#!/usr/bin/env bash
# =============================================================================
# run_sys.sh : run the test build's sessions and count the verdicts
# =============================================================================

set -u
cd "$(dirname "$0")/../../.."

binary=build/tan_sys/Vtb_tan_test
logs=build/tan_sys/logs
jobs=${TAN_SYS_JOBS:-2}
mkdir -p "$logs"

runs=("$@")
commands=()
for run in "${runs[@]}"; do
  name=${run%%:*}
  seed=${run##*:}
  log=$logs/${name}_${seed}.log
  rm -f "$log" "$log.rc"
  # Registers without a reset and the macro models start from values drawn
  # from the seed.
  args="+TEST=${name} +SEED=${seed} +verilator+seed+${seed} +verilator+rand+reset+2"
  if [ -x "$binary" ]; then
    commands+=("timeout 3600 $binary $args > $log 2>&1; echo \$? > $log.rc")
  else
    commands+=("echo 'no binary $binary' > $log; echo 127 > $log.rc")
  fi
done
printf '%s\0' "${commands[@]}" | xargs -0 -P "$jobs" -I{} bash -c '{}'

# ---------------------------------------------------------------- verdicts
passed=0
failed=0
for run in "${runs[@]}"; do
  name=${run%%:*}
  seed=${run##*:}
  log=$logs/${name}_${seed}.log
  rc=$(cat "$log.rc" 2>/dev/null || echo 127)
  grep '^MEASURE ' "$log" 2>/dev/null | sed -e "s/^/${name}:${seed} /"
  if [ "$rc" = 0 ] && grep -q "^PASS tan_test/${name} seed=${seed} " "$log" && ! grep -q '^FAIL' "$log"; then
    echo "PASS ${name}:${seed}"
    passed=$((passed + 1))
  else
    echo "FAIL ${name}:${seed} (log $log)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
