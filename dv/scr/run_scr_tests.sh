#!/usr/bin/env bash
# =============================================================================
# run_scr_tests.sh : run the scrub engine testbench runs
# =============================================================================

set -u
cd "$(dirname "$0")/../.."

runs=("$@")
if [ ${#runs[@]} -eq 0 ]; then
  read -r -a runs <<< "$(sed -e 's/#.*//' dv/scr/tests/scrub.runs | tr '\n' ' ')"
fi

build=${SCR_BUILD:-build/scr}
known_file=dv/scr/known_failures.txt
jobs=${SCR_RUN_JOBS:-4}
limit=${SCR_RUN_SECONDS:-120}
mkdir -p $build/logs

# --------------------------------------------------------------- job list
commands=()
labels=()
logs=()
for run in "${runs[@]}"; do
  bench=small
  case "$run" in
    */*) bench=${run%%/*}; run=${run#*/} ;;
  esac
  name=${run%%:*}
  seed=${run##*:}
  log=$build/logs/${bench}_${name}_${seed}.log
  # Registers without a reset start from values drawn from the test seed.
  args="+TEST=${name} +SEED=${seed} +verilator+seed+${seed} +verilator+rand+reset+2"
  labels+=("${bench}/${name} seed=${seed}")
  logs+=("$log")
  commands+=("timeout $limit $build/${bench}/Vtb_scr_${bench} ${args} > ${log} 2>&1; echo \$? > ${log}.rc")
done
labels+=("ref/selftest seed=1")
logs+=("$build/logs/ref_selftest.log")
commands+=("timeout $limit $build/ref/Vscr_ref_selftest +verilator+seed+1 > $build/logs/ref_selftest.log 2>&1; echo \$? > $build/logs/ref_selftest.log.rc")

for log in "${logs[@]}"; do rm -f "$log" "$log.rc"; done
printf '%s\0' "${commands[@]}" | xargs -0 -P "$jobs" -I{} bash -c '{}'

# ----------------------------------------------------------------- verdicts
# A known failure is named as test, test:seed, bench/test or bench/test:seed.
known_reason() {
  local label=$1 bench name seed key reason
  [ -f "$known_file" ] || return 1
  bench=${label%%/*}
  name=${label#*/}
  name=${name%% *}
  seed=${label##*seed=}
  while read -r key reason; do
    case "$key" in
      ''|'#'*) continue ;;
    esac
    if [ "$key" = "$name" ] || [ "$key" = "${name}:${seed}" ] ||
       [ "$key" = "${bench}/${name}" ] || [ "$key" = "${bench}/${name}:${seed}" ]; then
      echo "$reason"
      return 0
    fi
  done < "$known_file"
  return 1
}

# A run passes only with exit code 0, a PASS line and no FAIL line. A
# listed failure is counted on its own line.
passed=0
failed=0
known=0
for k in "${!labels[@]}"; do
  label=${labels[$k]}
  log=${logs[$k]}
  rc=$(cat "$log.rc" 2>/dev/null || echo 127)
  if [ "$rc" = 0 ] && grep -q '^PASS ' "$log" && ! grep -q '^FAIL' "$log"; then
    echo "PASS $label"
    passed=$((passed + 1))
  elif reason=$(known_reason "$label"); then
    echo "KNOWN $label ($reason, log $log)"
    known=$((known + 1))
  else
    echo "FAIL $label (rc $rc, log $log)"
    failed=$((failed + 1))
  fi
done

echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
