#!/usr/bin/env bash
# =============================================================================
# run_tan_tests.sh : run the access network testbench runs
# =============================================================================
# Arguments are test:seed runs of the stress build. Without arguments the
# list comes from dv/tan/tests/stress.runs. Each run writes its own coverage
# data file, which make coverage reuses.

set -u
cd "$(dirname "$0")/.."

runs=("$@")
if [ ${#runs[@]} -eq 0 ]; then
  read -r -a runs <<< "$(sed -e 's/#.*//' dv/tan/tests/stress.runs | tr '\n' ' ')"
fi

build=${TAN_BUILD:-build/tan}
known_file=dv/tan/known_failures.txt
jobs=${TAN_RUN_JOBS:-2}
limit=${TAN_RUN_SECONDS:-3600}
mkdir -p $build/logs $build/coverage

# --------------------------------------------------------------- job list
commands=()
labels=()
logs=()
for run in "${runs[@]}"; do
  name=${run%%:*}
  seed=${run##*:}
  log=$build/logs/stress_${name}_${seed}.log
  data=$build/coverage/${name}_${seed}.dat
  rm -f "$data"
  # Registers without a reset start from values drawn from the test seed.
  args="+TEST=${name} +SEED=${seed} +verilator+seed+${seed} +verilator+rand+reset+2"
  args="$args +verilator+coverage+file+${data}"
  labels+=("stress/${name} seed=${seed}")
  logs+=("$log")
  commands+=("timeout $limit $build/stress/Vtb_tan_stress ${args} > ${log} 2>&1; echo \$? > ${log}.rc")
done
labels+=("ref/selftest seed=1")
logs+=("$build/logs/ref_selftest.log")
commands+=("timeout $limit $build/ref/Vtan_ref_selftest +verilator+seed+1 +verilator+rand+reset+2 > $build/logs/ref_selftest.log 2>&1; echo \$? > $build/logs/ref_selftest.log.rc")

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
  grep -h '^MEASURE ' "$log" 2>/dev/null | sed -e "s|^|${label%% *}: |"
  if [ "$rc" = 0 ] && grep -q '^PASS ' "$log" && ! grep -q '^FAIL' "$log"; then
    if reason=$(known_reason "$label"); then
      echo "PASS $label (listed as known: $reason)"
    else
      echo "PASS $label"
    fi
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
