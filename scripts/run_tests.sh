#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run the top-level tests on both builds
# =============================================================================
# Arguments are test:seed runs. Without arguments the list comes from
# dv/tests.mk.

set -u
cd "$(dirname "$0")/.."

runs=("$@")
if [ ${#runs[@]} -eq 0 ]; then
  read -r -a runs <<< "$(make --no-print-directory -s -f dv/tests.mk tb-list)"
fi

known_file=dv/known_failures.txt
jobs=${TB_RUN_JOBS:-$(nproc)}
mkdir -p build/tb_large/logs build/tb_small/logs build/tb_large/coverage build/tb_small/coverage

# --------------------------------------------------------------- job list
commands=()
data_files=()
labels=()
logs=()
for build in large small; do
  for run in "${runs[@]}"; do
    name=${run%%:*}
    seed=${run##*:}
    log=build/tb_${build}/logs/${name}_${seed}.log
    data=build/tb_${build}/coverage/${name}_${seed}.dat
    labels+=("${build}/${name} seed=${seed}")
    logs+=("$log")
    data_files+=("$data")
    commands+=("build/tb_${build}/Vtb_${build} +TEST=${name} +SEED=${seed} +verilator+seed+${seed} +verilator+rand+reset+2 +verilator+coverage+file+${data} > ${log} 2>&1; echo \$? > ${log}.rc")
  done
done
labels+=("ref_selftest")
logs+=("build/tb_large/logs/ref_selftest.log")
commands+=("build/tb_large/ref/Vref_selftest > build/tb_large/logs/ref_selftest.log 2>&1; echo \$? > build/tb_large/logs/ref_selftest.log.rc")

for log in "${logs[@]}"; do rm -f "$log" "$log.rc"; done
rm -f "${data_files[@]}"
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

passed=0
failed=0
unexpected=0
for k in "${!labels[@]}"; do
  label=${labels[$k]}
  log=${logs[$k]}
  rc=$(cat "$log.rc" 2>/dev/null || echo 127)
  if [ "$rc" = 0 ] && grep -q '^PASS ' "$log" && ! grep -q '^FAIL' "$log"; then
    echo "PASS $label"
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if reason=$(known_reason "$label"); then
      echo "FAIL $label (known: $reason)"
    else
      echo "FAIL $label (log $log)"
      unexpected=$((unexpected + 1))
    fi
  fi
done

echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
