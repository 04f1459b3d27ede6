#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run the top-level tests on every build
# =============================================================================
# Arguments are test:seed runs for the large and the small build, then
# --net and the runs of the net build. Without arguments both lists come from
# dv/tests.mk. Each run writes its own coverage data file.

set -u
cd "$(dirname "$0")/.."

runs=()
net_runs=()
if [ $# -eq 0 ]; then
  read -r -a runs <<< "$(make --no-print-directory -s -f dv/tests.mk tb-list)"
  read -r -a net_runs <<< "$(make --no-print-directory -s -f dv/tests.mk tb-net-list)"
else
  target=runs
  for arg in "$@"; do
    if [ "$arg" = "--net" ]; then
      target=net_runs
    elif [ $target = runs ]; then
      runs+=("$arg")
    else
      net_runs+=("$arg")
    fi
  done
fi

known_file=dv/known_failures.txt
jobs=${TB_RUN_JOBS:-$(nproc)}
for build in large small net; do
  mkdir -p build/tb_${build}/logs build/tb_${build}/coverage
done

# --------------------------------------------------------------- job list
commands=()
labels=()
logs=()
for build in large small net; do
  if [ $build = net ]; then
    build_runs=("${net_runs[@]}")
  else
    build_runs=("${runs[@]}")
  fi
  for run in "${build_runs[@]}"; do
    name=${run%%:*}
    seed=${run##*:}
    log=build/tb_${build}/logs/${name}_${seed}.log
    data=build/tb_${build}/coverage/${name}_${seed}.dat
    rm -f "$data"
    # Registers without a reset and the memory models start from values
    # drawn from the test seed.
    args="+TEST=${name} +SEED=${seed} +verilator+seed+${seed} +verilator+rand+reset+2"
    args="$args +verilator+coverage+file+${data}"
    labels+=("${build}/${name} seed=${seed}")
    logs+=("$log")
    commands+=("build/tb_${build}/Vtb_${build} ${args} > ${log} 2>&1; echo \$? > ${log}.rc")
  done
done
labels+=("ref_selftest")
logs+=("build/tb_large/logs/ref_selftest.log")
commands+=("build/tb_large/ref/Vref_selftest > build/tb_large/logs/ref_selftest.log 2>&1; echo \$? > build/tb_large/logs/ref_selftest.log.rc")

for log in "${logs[@]}"; do rm -f "$log" "$log.rc"; done
printf '%s\0' "${commands[@]}" | xargs -0 -P "$jobs" -I{} bash -c '{}'

# ----------------------------------------------------------------- verdicts
# A known failure is named as test, test:seed, build/test or build/test:seed.
known_reason() {
  local label=$1 build name seed key reason
  [ -f "$known_file" ] || return 1
  build=${label%%/*}
  name=${label#*/}
  name=${name%% *}
  seed=${label##*seed=}
  while read -r key reason; do
    case "$key" in
      ''|'#'*) continue ;;
    esac
    if [ "$key" = "$name" ] || [ "$key" = "${name}:${seed}" ] ||
       [ "$key" = "${build}/${name}" ] || [ "$key" = "${build}/${name}:${seed}" ]; then
      echo "$reason"
      return 0
    fi
  done < "$known_file"
  return 1
}

# A listed failure is counted on its own line, as neither a pass nor a
# failure. A listed test that passes counts as passed.
passed=0
failed=0
known=0
for k in "${!labels[@]}"; do
  label=${labels[$k]}
  log=${logs[$k]}
  rc=$(cat "$log.rc" 2>/dev/null || echo 127)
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
    echo "FAIL $label (log $log)"
    failed=$((failed + 1))
  fi
done

echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
